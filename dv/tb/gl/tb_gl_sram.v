// SRAM macro models for the netlist replay

// The netlist converter instantiates these in place of the IHP macros, with
// the shape from the macro name. They follow the RAM wrapper model: a masked
// write, a registered read, and the output held between reads.

module tb_gl_sram_1p #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64
) (
    input  wire                     A_CLK,
    input  wire                     A_MEN,
    input  wire                     A_WEN,
    input  wire                     A_REN,
    input  wire [$clog2(DEPTH)-1:0] A_ADDR,
    input  wire [        WIDTH-1:0] A_DIN,
    input  wire                     A_DLY,
    output reg  [        WIDTH-1:0] A_DOUT,
    input  wire [        WIDTH-1:0] A_BM,
    input  wire                     A_BIST_CLK,
    input  wire                     A_BIST_EN,
    input  wire                     A_BIST_MEN,
    input  wire                     A_BIST_WEN,
    input  wire                     A_BIST_REN,
    input  wire [$clog2(DEPTH)-1:0] A_BIST_ADDR,
    input  wire [        WIDTH-1:0] A_BIST_DIN,
    input  wire [        WIDTH-1:0] A_BIST_BM
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      A_DOUT <= memory[A_ADDR];
    end
  end

endmodule

module tb_gl_sram_2p #(
    parameter DEPTH = 512,
    parameter WIDTH = 32
) (
    input  wire                     A_CLK,
    input  wire                     A_MEN,
    input  wire                     A_WEN,
    input  wire                     A_REN,
    input  wire [$clog2(DEPTH)-1:0] A_ADDR,
    input  wire [        WIDTH-1:0] A_DIN,
    input  wire                     A_DLY,
    output wire [        WIDTH-1:0] A_DOUT,
    input  wire [        WIDTH-1:0] A_BM,
    input  wire                     A_BIST_CLK,
    input  wire                     A_BIST_EN,
    input  wire                     A_BIST_MEN,
    input  wire                     A_BIST_WEN,
    input  wire                     A_BIST_REN,
    input  wire [$clog2(DEPTH)-1:0] A_BIST_ADDR,
    input  wire [        WIDTH-1:0] A_BIST_DIN,
    input  wire [        WIDTH-1:0] A_BIST_BM,
    input  wire                     B_CLK,
    input  wire                     B_MEN,
    input  wire                     B_WEN,
    input  wire                     B_REN,
    input  wire [$clog2(DEPTH)-1:0] B_ADDR,
    input  wire [        WIDTH-1:0] B_DIN,
    input  wire                     B_DLY,
    output reg  [        WIDTH-1:0] B_DOUT,
    input  wire [        WIDTH-1:0] B_BM,
    input  wire                     B_BIST_CLK,
    input  wire                     B_BIST_EN,
    input  wire                     B_BIST_MEN,
    input  wire                     B_BIST_WEN,
    input  wire                     B_BIST_REN,
    input  wire [$clog2(DEPTH)-1:0] B_BIST_ADDR,
    input  wire [        WIDTH-1:0] B_BIST_DIN,
    input  wire [        WIDTH-1:0] B_BIST_BM
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];

  // Write on port A and read on port B, as the wrapper connects them
  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_REN) begin
      B_DOUT <= memory[B_ADDR];
    end
  end

  assign A_DOUT = {WIDTH{1'b0}};

endmodule
