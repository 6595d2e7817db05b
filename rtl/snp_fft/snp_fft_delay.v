// FFT feedback delay line

module snp_fft_delay #(
    parameter DEPTH = 512,
    parameter ADDR_WIDTH = 9,
    parameter WIDTH = 42
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             test_en,
    input  wire             shift,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] head
);

  `include "snp_fft_defs.vh"

  localparam [ADDR_WIDTH-1:0] POINTER_ONE = 1;
  localparam [0:0] BY_ROW = DEPTH >= 2 * SNP_FFT_DELAY_ROW;
  localparam integer ROW_WORDS = DEPTH > SNP_FFT_DELAY_ROW ? SNP_FFT_DELAY_ROW : DEPTH;
  localparam integer ROWS = DEPTH / ROW_WORDS;
  localparam integer WORD_BITS = $clog2(ROW_WORDS);
  localparam integer LOADS = BY_ROW ? ROW_WORDS - 1 : DEPTH;

  reg  [ADDR_WIDTH-1:0] fft_pointer;
  reg  [ADDR_WIDTH-1:0] fft_next;
  reg  [     WIDTH-1:0] fft_head;
  wire                  fft_head_clk;
  wire [     WIDTH-1:0] fft_head_next;
  wire [      ROWS-1:0] fft_row_load;
  wire [     LOADS-1:0] fft_word_load;
  wire                  fft_commit;
  wire                  fft_read_advance;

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

  genvar row;
  genvar entry;
  generate
    if (BY_ROW) begin : g_by_row
      localparam integer ROW_WIDTH = ROW_WORDS * WIDTH;
      localparam integer ROW_BITS = ADDR_WIDTH - WORD_BITS;
      localparam [WORD_BITS-1:0] LAST_WORD = {WORD_BITS{1'b1}};
      localparam [ROWS-1:0] SELECT_FIRST = 1;

      wire [WORD_BITS-1:0] fft_column = fft_pointer[WORD_BITS-1:0];
      wire [ ROW_BITS-1:0] fft_row = fft_pointer[ADDR_WIDTH-1:WORD_BITS];
      wire [WORD_BITS-1:0] fft_read_word = fft_next[WORD_BITS-1:0];
      reg  [     ROWS-1:0] fft_read_select;
      wire [ROW_WIDTH-1:0] fft_read_tree                                 [   1:2*ROWS-1];
      wire [ROW_WIDTH-1:0] fft_row_in;
      wire                 fft_commit_clk;
      wire [    WIDTH-1:0] fft_read_row_word                             [0:ROW_WORDS-1];

      // Stage the words of the row under the pointer
      for (entry = 0; entry < ROW_WORDS - 1; entry = entry + 1) begin : g_stage
        wire             stage_clk;
        reg  [WIDTH-1:0] stage_word;

        assign fft_word_load[entry] = shift && fft_column == entry;

        snp_clk_gate u_gate_stage (
            .clk    (clk),
            .en     (fft_word_load[entry]),
            .test_en(test_en),
            .gclk   (stage_clk)
        );

        always @(posedge stage_clk) begin
          stage_word <= wdata;
        end

        assign fft_row_in[entry*WIDTH+:WIDTH] = stage_word;
      end

      // Write the row with its last word straight from the input
      assign fft_row_in[ROW_WIDTH-1-:WIDTH] = wdata;
      assign fft_commit = shift && fft_column == LAST_WORD;

      snp_clk_gate u_gate_commit (
          .clk    (clk),
          .en     (fft_commit),
          .test_en(test_en),
          .gclk   (fft_commit_clk)
      );

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire                 row_clk;
        reg  [ROW_WIDTH-1:0] row_word;

        assign fft_row_load[row] = fft_commit && fft_row == row;

        snp_clk_gate u_gate_row (
            .clk    (fft_commit_clk),
            .en     (fft_row_load[row]),
            .test_en(test_en),
            .gclk   (row_clk)
        );

        always @(posedge row_clk) begin
          row_word <= fft_row_in;
        end

        assign fft_read_tree[ROWS+row] = row_word & {ROW_WIDTH{fft_read_select[row]}};
      end

      // Read the row under the read pointer in place. It is written again
      // only after the read has left it, because the line holds at least two
      // rows, so the select tree switches once per row.
      assign fft_read_advance = shift && fft_read_word == LAST_WORD;

      // Select the read row one-hot, so that each select bit drives one row
      // only
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_read_select <= SELECT_FIRST;
        end else if (fft_read_advance) begin
          fft_read_select <= {fft_read_select[ROWS-2:0], fft_read_select[ROWS-1]};
        end
      end

      for (row = 1; row < ROWS; row = row + 1) begin : g_read_tree
        assign fft_read_tree[row] = fft_read_tree[2*row] | fft_read_tree[2*row+1];
      end

      for (entry = 0; entry < ROW_WORDS; entry = entry + 1) begin : g_read_word
        assign fft_read_row_word[entry] = fft_read_tree[1][entry*WIDTH+:WIDTH];
      end

      assign fft_head_next = fft_read_row_word[fft_read_word];
    end else begin : g_by_word
      wire [WIDTH-1:0] fft_word[0:DEPTH-1];

      assign fft_commit = 1'b0;
      assign fft_read_advance = 1'b0;

      // Gate each word under its row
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
            .test_en(test_en),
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
              .test_en(test_en),
              .gclk   (entry_clk)
          );

          always @(posedge entry_clk) begin
            entry_word <= wdata;
          end

          assign fft_word[row*ROW_WORDS+entry] = entry_word;
        end
      end

      assign fft_head_next = fft_word[fft_next];
    end
  endgenerate

  // Load the word after the pointer as the next head, so that the butterfly
  // never starts behind the read select. It was written DEPTH - 1 shifts
  // before this one.
  snp_clk_gate u_gate_head (
      .clk    (clk),
      .en     (shift),
      .test_en(test_en),
      .gclk   (fft_head_clk)
  );

  always @(posedge fft_head_clk) begin
    fft_head <= fft_head_next;
  end

  assign head = fft_head;

endmodule
