// FFT feedback delay line

module snp_fft_delay #(
    parameter DEPTH = 512,
    parameter ADDR_WIDTH = 9,
    parameter WIDTH = 42
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             shift,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] head
);

  localparam [ADDR_WIDTH-1:0] POINTER_ONE = 1;

  reg  [ADDR_WIDTH-1:0] fft_pointer;
  wire [     WIDTH-1:0] fft_word      [0:DEPTH-1];
  wire [     DEPTH-1:0] fft_word_load;

  // Advance the write pointer on every shift
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_pointer <= {ADDR_WIDTH{1'b0}};
    end else if (shift) begin
      fft_pointer <= fft_pointer + POINTER_ONE;
    end
  end

  // Clock only the word under the pointer
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire             entry_clk;
      reg  [WIDTH-1:0] entry_word;

      assign fft_word_load[entry] = shift && fft_pointer == entry;

      snp_clk_gate u_gate_entry (
          .clk    (clk),
          .en     (fft_word_load[entry]),
          .test_en(1'b0),
          .gclk   (entry_clk)
      );

      always @(posedge entry_clk) begin
        entry_word <= wdata;
      end

      assign fft_word[entry] = entry_word;
    end
  endgenerate

  // The word under the pointer was written DEPTH shifts ago
  assign head = fft_word[fft_pointer];

endmodule
