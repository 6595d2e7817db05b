// Unsigned normalizer

module snp_eq_fnorm #(
    parameter IN_WIDTH  = 34,
    parameter EXP_WIDTH = 10,
    parameter COPIES    = 1
) (
    input  wire                        clk_s1,
    input  wire                        clk_s2,
    input  wire        [ IN_WIDTH-1:0] value,
    input  wire signed [EXP_WIDTH-1:0] exponent,
    output reg         [COPIES*16-1:0] mantissa_s2,
    output reg signed  [EXP_WIDTH-1:0] exponent_s2,
    output reg                         zero_s2
);

  localparam integer LEAD_WIDTH = $clog2(IN_WIDTH + 1);
  localparam integer WIDE = IN_WIDTH + 31;
  localparam signed [EXP_WIDTH-1:0] MANTISSA_TOP = 15;

  reg         [  IN_WIDTH-1:0] value_s1;
  reg signed  [ EXP_WIDTH-1:0] exponent_s1;
  reg         [LEAD_WIDTH-1:0] lead_s1;
  reg                          zero_s1;
  reg         [LEAD_WIDTH-1:0] lead;
  reg         [      WIDE-1:0] shifted;
  wire signed [ EXP_WIDTH-1:0] lead_exponent;
  integer                      bit_index;

  // Find the leading one
  always @(*) begin
    lead = {LEAD_WIDTH{1'b0}};
    for (bit_index = 0; bit_index < IN_WIDTH; bit_index = bit_index + 1) begin
      if (value[bit_index]) begin
        lead = bit_index[LEAD_WIDTH-1:0];
      end
    end
  end

  always @(posedge clk_s1) begin
    value_s1    <= value;
    exponent_s1 <= exponent;
    lead_s1     <= lead;
    zero_s1     <= ~|value;
  end

  // Move the leading one to bit 31, truncating below bit 16
  always @(*) begin
    shifted = {{31{1'b0}}, value_s1} << 31;
    shifted = shifted >> lead_s1;
  end

  assign lead_exponent = $signed({{(EXP_WIDTH - LEAD_WIDTH) {1'b0}}, lead_s1});

  // Keep every copy of the mantissa, so that each multiplier has its own driver
  (* keep *)
  always @(posedge clk_s2) begin
    mantissa_s2 <= zero_s1 ? {COPIES * 16{1'b0}} : {COPIES{shifted[31:16]}};
  end

  always @(posedge clk_s2) begin
    exponent_s2 <= zero_s1 ? {EXP_WIDTH{1'b0}} : exponent_s1 + lead_exponent - MANTISSA_TOP;
    zero_s2     <= zero_s1;
  end

endmodule
