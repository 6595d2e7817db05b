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

  `include "snp_fft_defs.vh"

  localparam [ADDR_WIDTH-1:0] POINTER_ONE = 1;
  localparam integer ROW_WORDS = DEPTH > SNP_FFT_DELAY_ROW ? SNP_FFT_DELAY_ROW : DEPTH;
  localparam integer ROWS = DEPTH / ROW_WORDS;
  localparam integer WORD_BITS = $clog2(ROW_WORDS);

  reg  [ADDR_WIDTH-1:0] fft_pointer;
  reg  [ADDR_WIDTH-1:0] fft_next;
  reg  [     WIDTH-1:0] fft_head;
  wire                  fft_head_clk;
  wire [     WIDTH-1:0] fft_word      [0:DEPTH-1];
  wire [      ROWS-1:0] fft_row_load;
  wire [     DEPTH-1:0] fft_word_load;

  // Advance the write pointer and its successor on every shift
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_pointer <= {ADDR_WIDTH{1'b0}};
      fft_next <= POINTER_ONE;
    end else if (shift) begin
      fft_pointer <= fft_next;
      fft_next <= fft_next + POINTER_ONE;
    end
  end

  // Gate each row, and each word under its row. The word gates then see a
  // clock only while their row is written, rather than on every cycle.
  genvar row;
  genvar entry;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_clk;

      if (ROWS > 1) begin : g_select
        assign fft_row_load[row] = shift && fft_pointer[ADDR_WIDTH-1:WORD_BITS] == row;
      end else begin : g_single
        assign fft_row_load[row] = shift;
      end

      snp_clk_gate u_gate_row (
          .clk    (clk),
          .en     (fft_row_load[row]),
          .test_en(1'b0),
          .gclk   (row_clk)
      );

      for (entry = 0; entry < ROW_WORDS; entry = entry + 1) begin : g_entry
        wire             entry_clk;
        reg  [WIDTH-1:0] entry_word;

        assign fft_word_load[row*ROW_WORDS+entry] = fft_row_load[row] &&
            fft_pointer[WORD_BITS-1:0] == entry;

        snp_clk_gate u_gate_entry (
            .clk    (row_clk),
            .en     (fft_word_load[row*ROW_WORDS+entry]),
            .test_en(1'b0),
            .gclk   (entry_clk)
        );

        always @(posedge entry_clk) begin
          entry_word <= wdata;
        end

        assign fft_word[row*ROW_WORDS+entry] = entry_word;
      end
    end
  endgenerate

  // Load the word after the pointer as the next head, so that the butterfly
  // never starts behind the read select. It was written DEPTH - 1 shifts
  // before this one.
  snp_clk_gate u_gate_head (
      .clk    (clk),
      .en     (shift),
      .test_en(1'b0),
      .gclk   (fft_head_clk)
  );

  always @(posedge fft_head_clk) begin
    fft_head <= fft_word[fft_next];
  end

  assign head = fft_head;

endmodule
