// FFT feedback delay line

module snp_fft_delay #(
    parameter DEPTH = 512,
    parameter ADDR_WIDTH = 9,
    parameter WIDTH = 40,
    parameter USE_RAM = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sleep,
    input  wire             shift,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] head
);

  // Flop lines up to this depth move every word on each shift
  localparam integer SHIFT_DEPTH_MAX = 8;

  generate
    if (USE_RAM) begin : g_ram
      localparam [ADDR_WIDTH-1:0] ADDR_ONE = 1;
      localparam [ADDR_WIDTH-1:0] ADDR_TWO = 2;

      reg  [ADDR_WIDTH-1:0] fft_pointer;
      wire [     WIDTH-1:0] fft_rd_data;
      reg                   fft_read_s1;
      reg  [     WIDTH-1:0] fft_head;
      reg  [     WIDTH-1:0] fft_next;

      // Advance the write pointer on every shift
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_pointer <= {ADDR_WIDTH{1'b0}};
        end else if (shift) begin
          fft_pointer <= fft_pointer + ADDR_ONE;
        end
      end

      // Fetch the word two shifts ahead of the write. The macro output then
      // only feeds the head registers, and a read never meets the write
      // address, which the macros leave undefined.
      snp_ram_2p #(
          .DEPTH     (DEPTH),
          .WIDTH     (WIDTH),
          .ADDR_WIDTH(ADDR_WIDTH)
      ) u_ram (
          .clk    (clk),
          .sleep  (sleep),
          .wr_en  (shift),
          .wr_addr(fft_pointer),
          .wr_mask({WIDTH{1'b1}}),
          .wr_data(wdata),
          .rd_en  (shift),
          .rd_addr(fft_pointer + ADDR_TWO),
          .rd_data(fft_rd_data)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_read_s1 <= 1'b0;
        end else begin
          fft_read_s1 <= shift;
        end
      end

      // Move the next word to the head on a shift. A fetch that returns in
      // the same cycle goes straight to the head, because the word it would
      // replace has just been taken.
      always @(posedge clk) begin
        if (shift && fft_read_s1) begin
          fft_head <= fft_rd_data;
        end else if (shift) begin
          fft_head <= fft_next;
        end
        if (fft_read_s1 && !shift) begin
          fft_next <= fft_rd_data;
        end
      end

      assign head = fft_head;
    end else if (DEPTH <= SHIFT_DEPTH_MAX) begin : g_shift
      wire                   fft_line_clk;
      reg  [DEPTH*WIDTH-1:0] fft_line;

      snp_clk_gate u_clk_gate (
          .clk    (clk),
          .en     (shift),
          .test_en(1'b0),
          .gclk   (fft_line_clk)
      );

      // Shift the whole line
      always @(posedge fft_line_clk) begin
        fft_line <= {fft_line[(DEPTH-1)*WIDTH-1:0], wdata};
      end

      assign head = fft_line[DEPTH*WIDTH-1-:WIDTH];
    end else begin : g_token
      localparam [DEPTH-1:0] TOKEN_FIRST = 1;

      wire             fft_shift_clk;
      reg  [DEPTH-1:0] fft_token;
      wire [DEPTH-1:0] fft_token_next;
      wire [DEPTH-1:0] fft_column     [0:WIDTH-1];
      wire [WIDTH-1:0] fft_head_next;
      reg  [WIDTH-1:0] fft_head;

      snp_clk_gate u_clk_gate (
          .clk    (clk),
          .en     (shift),
          .test_en(1'b0),
          .gclk   (fft_shift_clk)
      );

      // Rotate the one-hot write position on every shift
      assign fft_token_next = {fft_token[DEPTH-2:0], fft_token[DEPTH-1]};

      always @(posedge fft_shift_clk or negedge rst_n) begin
        if (!rst_n) begin
          fft_token <= TOKEN_FIRST;
        end else begin
          fft_token <= fft_token_next;
        end
      end

      // Clock only the entry under the token
      genvar entry;
      genvar bit_index;
      for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
        wire             entry_clk;
        reg  [WIDTH-1:0] entry_word;

        snp_clk_gate u_clk_gate (
            .clk    (clk),
            .en     (shift & fft_token[entry]),
            .test_en(1'b0),
            .gclk   (entry_clk)
        );

        always @(posedge entry_clk) begin
          entry_word <= wdata;
        end

        for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
          assign fft_column[bit_index][entry] = entry_word[bit_index] & fft_token_next[entry];
        end
      end

      // Register the entry after the token as the next head, so that the
      // head never passes through the read select
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_read
        assign fft_head_next[bit_index] = |fft_column[bit_index];
      end

      always @(posedge fft_shift_clk) begin
        fft_head <= fft_head_next;
      end

      assign head = fft_head;
    end
  endgenerate

endmodule
