// FFT butterfly stage

module snp_fft_bf #(
    parameter DELAY = 512,
    parameter DELAY_ADDR_WIDTH = 9,
    parameter STORE_WIDTH = 21,
    parameter PHASE_BIT = 9,
    parameter SCALE = 1,
    parameter ROTATE = 0,
    parameter [9:0] COUNT_INIT = 10'd0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        srst,
    input  wire        in_valid,
    input  wire [20:0] in_re,
    input  wire [20:0] in_im,
    input  wire        in_inverse,
    output reg         out_valid,
    output reg  [20:0] out_re,
    output reg  [20:0] out_im,
    output reg         out_inverse
);

  `include "snp_defs.vh"
  `include "snp_fft_defs.vh"

  localparam integer DATA_WIDTH = SNP_FFT_INTERNAL_W;
  localparam integer EXTEND_WIDTH = DATA_WIDTH - STORE_WIDTH;
  localparam [9:0] COUNT_ONE = 10'd1;
  localparam [9:0] COUNT_LAST = 10'd1023;
  localparam [DATA_WIDTH:0] SUM_ONE = 1;
  localparam [10:0] DELAY_TOKENS = DELAY;

  reg  [              9:0] fft_count;
  reg                      fft_previous_inverse;
  wire                     fft_phase = fft_count[PHASE_BIT];
  wire                     fft_second_half;
  wire [2*STORE_WIDTH-1:0] fft_head_word;
  wire [2*STORE_WIDTH-1:0] fft_store_word;
  wire [   DATA_WIDTH-1:0] fft_a_re;
  wire [   DATA_WIDTH-1:0] fft_a_im;
  reg  [   DATA_WIDTH-1:0] fft_b_re;
  reg  [   DATA_WIDTH-1:0] fft_b_im;
  wire [     DATA_WIDTH:0] fft_sum_re;
  wire [     DATA_WIDTH:0] fft_sum_im;
  wire [     DATA_WIDTH:0] fft_diff_re;
  wire [     DATA_WIDTH:0] fft_diff_im;
  wire [   DATA_WIDTH-1:0] fft_top_re;
  wire [   DATA_WIDTH-1:0] fft_top_im;
  wire [   DATA_WIDTH-1:0] fft_bottom_re;
  wire [   DATA_WIDTH-1:0] fft_bottom_im;
  wire [   DATA_WIDTH-1:0] fft_write_re;
  wire [   DATA_WIDTH-1:0] fft_write_im;

  // Count frame positions of the incoming data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_count <= COUNT_INIT;
      fft_previous_inverse <= 1'b0;
    end else if (srst) begin
      fft_count <= COUNT_INIT;
      fft_previous_inverse <= 1'b0;
    end else if (in_valid) begin
      fft_count <= fft_count + COUNT_ONE;
      if (fft_count == COUNT_LAST) begin
        fft_previous_inverse <= in_inverse;
      end
    end
  end

  // Rotate b by -j, or +j for an inverse, in the second half of the block
  generate
    if (ROTATE) begin : g_rotate
      assign fft_second_half = fft_count[PHASE_BIT+1];
    end else begin : g_no_rotate
      assign fft_second_half = 1'b0;
    end
  endgenerate

  always @(*) begin
    if (fft_second_half && in_inverse) begin
      fft_b_re = -in_im;
      fft_b_im = in_re;
    end else if (fft_second_half) begin
      fft_b_re = in_im;
      fft_b_im = -in_re;
    end else begin
      fft_b_re = in_re;
      fft_b_im = in_im;
    end
  end

  // Feedback delay line
  snp_fft_delay #(
      .DEPTH     (DELAY),
      .ADDR_WIDTH(DELAY_ADDR_WIDTH),
      .WIDTH     (2 * STORE_WIDTH)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .test_en(test_en),
      .shift(in_valid),
      .wdata(fft_store_word),
      .head(fft_head_word)
  );

  generate
    if (EXTEND_WIDTH > 0) begin : g_extend
      assign fft_a_re = {
        {EXTEND_WIDTH{fft_head_word[STORE_WIDTH-1]}}, fft_head_word[STORE_WIDTH-1:0]
      };
      assign fft_a_im = {
        {EXTEND_WIDTH{fft_head_word[2*STORE_WIDTH-1]}}, fft_head_word[2*STORE_WIDTH-1:STORE_WIDTH]
      };
    end else begin : g_full
      assign fft_a_re = fft_head_word[STORE_WIDTH-1:0];
      assign fft_a_im = fft_head_word[2*STORE_WIDTH-1:STORE_WIDTH];
    end
  endgenerate

  // Butterfly
  assign fft_sum_re  = {fft_a_re[DATA_WIDTH-1], fft_a_re} + {fft_b_re[DATA_WIDTH-1], fft_b_re};
  assign fft_sum_im  = {fft_a_im[DATA_WIDTH-1], fft_a_im} + {fft_b_im[DATA_WIDTH-1], fft_b_im};
  assign fft_diff_re = {fft_a_re[DATA_WIDTH-1], fft_a_re} - {fft_b_re[DATA_WIDTH-1], fft_b_re};
  assign fft_diff_im = {fft_a_im[DATA_WIDTH-1], fft_a_im} - {fft_b_im[DATA_WIDTH-1], fft_b_im};

  // Halve with rounding, or keep the low bits
  generate
    if (SCALE) begin : g_scale
      wire [DATA_WIDTH:0] fft_sum_re_round = fft_sum_re + SUM_ONE;
      wire [DATA_WIDTH:0] fft_sum_im_round = fft_sum_im + SUM_ONE;
      wire [DATA_WIDTH:0] fft_diff_re_round = fft_diff_re + SUM_ONE;
      wire [DATA_WIDTH:0] fft_diff_im_round = fft_diff_im + SUM_ONE;

      assign fft_top_re    = fft_sum_re_round[DATA_WIDTH:1];
      assign fft_top_im    = fft_sum_im_round[DATA_WIDTH:1];
      assign fft_bottom_re = fft_diff_re_round[DATA_WIDTH:1];
      assign fft_bottom_im = fft_diff_im_round[DATA_WIDTH:1];
    end else begin : g_wrap
      assign fft_top_re    = fft_sum_re[DATA_WIDTH-1:0];
      assign fft_top_im    = fft_sum_im[DATA_WIDTH-1:0];
      assign fft_bottom_re = fft_diff_re[DATA_WIDTH-1:0];
      assign fft_bottom_im = fft_diff_im[DATA_WIDTH-1:0];
    end
  endgenerate

  // Store the input while filling and the difference while computing
  assign fft_write_re   = fft_phase ? fft_bottom_re : in_re;
  assign fft_write_im   = fft_phase ? fft_bottom_im : in_im;
  assign fft_store_word = {fft_write_im[STORE_WIDTH-1:0], fft_write_re[STORE_WIDTH-1:0]};

  // Register the output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (srst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  // Output data of the previous frame carries that frame's direction
  wire fft_out_load = in_valid;
  wire fft_out_clk;

  snp_clk_gate u_gate_out (
      .clk    (clk),
      .en     (fft_out_load),
      .test_en(test_en),
      .gclk   (fft_out_clk)
  );

  always @(posedge fft_out_clk) begin
    out_re <= fft_phase ? fft_top_re : fft_a_re;
    out_im <= fft_phase ? fft_top_im : fft_a_im;
    out_inverse <= {1'b0, fft_count} < DELAY_TOKENS ? fft_previous_inverse : in_inverse;
  end

endmodule
