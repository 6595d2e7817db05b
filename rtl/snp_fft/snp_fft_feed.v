// FFT pipeline feeder

module snp_fft_feed (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        srst,
    input  wire        frame_valid,
    input  wire [20:0] frame_data,
    output wire        frame_pop,
    input  wire        word_valid,
    input  wire [63:0] word_data,
    output wire        word_pop,
    output reg         token_valid,
    output reg  [15:0] token_re,
    output reg  [15:0] token_im,
    output reg         token_inverse,
    output wire        meta_push,
    output wire [21:0] meta_data,
    output wire        busy
);

  `include "snp_defs.vh"

  localparam integer SAMPLE_WIDTH = SNP_SAMPLE_W;
  localparam integer WIDE_WIDTH = 2 * SAMPLE_WIDTH - 1;
  localparam integer FRAME_WIDTH = 21;

  // Frame word fields
  localparam integer FRAME_SHIFT0_LSB = 0;
  localparam integer FRAME_SHIFT1_LSB = 4;
  localparam integer FRAME_INVERSE_BIT = 19;
  localparam integer FRAME_ZERO_BIT = 20;

  localparam [9:0] COUNT_ONE = 10'd1;
  localparam [9:0] COUNT_LAST = 10'd1023;
  localparam signed [WIDE_WIDTH-1:0] SAMPLE_MAX = 31'sh0000_3fff;
  localparam signed [WIDE_WIDTH-1:0] SAMPLE_MIN = -31'sh0000_4000;
  localparam signed [WIDE_WIDTH-1:0] ROUND_HALF = 31'sh0000_0001;

  reg fft_active;
  reg fft_dummy;
  reg fft_flush_due;
  reg [FRAME_WIDTH-1:0] fft_frame;
  reg [9:0] fft_count;
  wire fft_zero = fft_frame[FRAME_ZERO_BIT] | fft_dummy;
  wire fft_antenna = fft_count[0];
  wire fft_emit = fft_active && (fft_zero || word_valid);
  wire fft_frame_end = fft_emit && fft_count == COUNT_LAST;
  wire fft_free = !fft_active || fft_frame_end;
  wire fft_load = fft_free && frame_valid;
  wire fft_load_dummy = fft_free && !frame_valid && fft_frame_end && fft_flush_due;

  // Sequence frames, flushing after a real frame when no frame follows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_active <= 1'b0;
      fft_dummy <= 1'b0;
      fft_flush_due <= 1'b0;
      fft_frame <= {FRAME_WIDTH{1'b0}};
      fft_count <= 10'd0;
    end else if (srst) begin
      fft_active <= 1'b0;
      fft_dummy <= 1'b0;
      fft_flush_due <= 1'b0;
      fft_frame <= {FRAME_WIDTH{1'b0}};
      fft_count <= 10'd0;
    end else begin
      if (fft_emit) begin
        fft_count <= fft_count + COUNT_ONE;
      end
      if (fft_load) begin
        fft_active <= 1'b1;
        fft_dummy <= 1'b0;
        fft_flush_due <= 1'b1;
        fft_frame <= frame_data;
      end else if (fft_load_dummy) begin
        fft_active <= 1'b1;
        fft_dummy <= 1'b1;
        fft_flush_due <= 1'b0;
        fft_frame <= {FRAME_WIDTH{1'b0}};
      end else if (fft_frame_end) begin
        fft_active <= 1'b0;
        fft_dummy  <= 1'b0;
      end
    end
  end

  assign frame_pop = fft_load;
  assign word_pop  = fft_emit && !fft_zero && fft_antenna;

  // Frame description for the output stage
  assign meta_push = fft_load || fft_load_dummy;
  assign meta_data = {fft_load_dummy, fft_load_dummy ? {FRAME_WIDTH{1'b0}} : frame_data};

  // Shift the antenna sample and saturate
  wire        [             3:0] fft_shift = fft_antenna ?
      fft_frame[FRAME_SHIFT1_LSB+:4] : fft_frame[FRAME_SHIFT0_LSB+:4];
  wire        [SAMPLE_WIDTH-1:0] fft_word_re = fft_antenna ?
      word_data[SNP_PAIR_A1_I_LSB+:SAMPLE_WIDTH] : word_data[SNP_PAIR_A0_I_LSB+:SAMPLE_WIDTH];
  wire        [SAMPLE_WIDTH-1:0] fft_word_im = fft_antenna ?
      word_data[SNP_PAIR_A1_Q_LSB+:SAMPLE_WIDTH] : word_data[SNP_PAIR_A0_Q_LSB+:SAMPLE_WIDTH];
  wire signed [WIDE_WIDTH-1:0] fft_extended_re = {
    {(WIDE_WIDTH - SAMPLE_WIDTH) {fft_word_re[SAMPLE_WIDTH-1]}}, fft_word_re
  };
  wire signed [WIDE_WIDTH-1:0] fft_extended_im = {
    {(WIDE_WIDTH - SAMPLE_WIDTH) {fft_word_im[SAMPLE_WIDTH-1]}}, fft_word_im
  };
  wire signed [WIDE_WIDTH-1:0] fft_shifted_re = fft_extended_re <<< fft_shift;
  wire signed [WIDE_WIDTH-1:0] fft_shifted_im = fft_extended_im <<< fft_shift;

  // Halve with rounding, so a shift code u scales by 2^(u-1)
  wire signed [WIDE_WIDTH-1:0] fft_wide_re = (fft_shifted_re + ROUND_HALF) >>> 1;
  wire signed [WIDE_WIDTH-1:0] fft_wide_im = (fft_shifted_im + ROUND_HALF) >>> 1;

  function [SAMPLE_WIDTH-1:0] saturate;
    input signed [WIDE_WIDTH-1:0] value;
    begin
      if (value > SAMPLE_MAX) begin
        saturate = SAMPLE_MAX[SAMPLE_WIDTH-1:0];
      end else if (value < SAMPLE_MIN) begin
        saturate = SAMPLE_MIN[SAMPLE_WIDTH-1:0];
      end else begin
        saturate = value[SAMPLE_WIDTH-1:0];
      end
    end
  endfunction

  // Register the token
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid <= 1'b0;
    end else if (srst) begin
      token_valid <= 1'b0;
    end else begin
      token_valid <= fft_emit;
    end
  end

  always @(posedge clk) begin
    if (fft_emit) begin
      token_re <= fft_zero ? {SAMPLE_WIDTH{1'b0}} : saturate(fft_wide_re);
      token_im <= fft_zero ? {SAMPLE_WIDTH{1'b0}} : saturate(fft_wide_im);
      token_inverse <= fft_frame[FRAME_INVERSE_BIT];
    end
  end

  assign busy = fft_active || token_valid;

endmodule
