// FFT output stage

module snp_fft_out (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        srst,
    input  wire        in_valid,
    input  wire [20:0] in_re,
    input  wire [20:0] in_im,
    input  wire        meta_push,
    input  wire [22:0] meta_data,
    input  wire        shift_push,
    input  wire [ 5:0] shift_data,
    input  wire        cp_valid,
    input  wire [39:0] cp_re,
    input  wire [39:0] cp_im,
    output wire        cp_pop,
    output reg         out_valid,
    output reg  [ 8:0] out_bin,
    output reg         out_ant,
    output reg  [15:0] out_re,
    output reg  [15:0] out_im,
    output reg  [ 5:0] out_exp,
    output reg         out_bank,
    output reg  [ 3:0] out_sym,
    output reg  [ 4:0] out_gain,
    output reg         out_overrun,
    output reg         out_inverse,
    output reg         out_search,
    output reg         out_last,
    output reg         done_valid,
    output reg         done_bank,
    output reg  [ 3:0] done_sym,
    output reg         done_overrun,
    output reg         done_search,
    output reg         cp_out_valid,
    output reg  [ 3:0] cp_out_sym,
    output reg         cp_out_bank,
    output reg  [39:0] cp_out_re,
    output reg  [39:0] cp_out_im,
    output wire        busy
);

  `include "snp_defs.vh"
  `include "snp_fft_defs.vh"

  localparam integer DATA_WIDTH = SNP_FFT_INTERNAL_W;
  localparam integer OUT_WIDTH = SNP_RE_W;
  localparam integer META_WIDTH = 23;
  localparam integer META_DEPTH = 4;
  localparam integer META_COUNT_WIDTH = 3;

  // Frame description fields
  localparam integer META_SHIFT0_LSB = 0;
  localparam integer META_SHIFT1_LSB = 4;
  localparam integer META_GAIN_LSB = 8;
  localparam integer META_SYM_LSB = 13;
  localparam integer META_BANK_BIT = 17;
  localparam integer META_OVERRUN_BIT = 18;
  localparam integer META_INVERSE_BIT = 19;
  localparam integer META_SEARCH_BIT = 21;
  localparam integer META_DUMMY_BIT = 22;

  // The first output of frame 0 leaves after 1,022 tokens of delay line
  localparam [9:0] POSITION_INIT = 10'd2;
  localparam [9:0] POSITION_ONE = 10'd1;
  localparam [9:0] POSITION_LAST = 10'd1023;
  localparam integer SCALE_WIDTH = SNP_FFT_OUT_SHIFT_W;
  localparam integer ROUNDED_WIDTH = DATA_WIDTH + 1;
  localparam [31:0] EXPONENT_WORD = SNP_FFT_EXP_BASE;
  localparam [5:0] EXPONENT_BASE = EXPONENT_WORD[5:0];
  localparam signed [ROUNDED_WIDTH-1:0] OUT_MAX = (1 <<< (OUT_WIDTH - 1)) - 1;
  localparam signed [ROUNDED_WIDTH-1:0] OUT_MIN = -(1 <<< (OUT_WIDTH - 1));
  localparam [DATA_WIDTH-1:0] DATA_ONE = 1;

  wire out_meta_full;
  wire out_meta_empty;
  wire [META_WIDTH-1:0] out_meta;
  wire [META_COUNT_WIDTH-1:0] out_meta_count;
  reg [9:0] out_position;
  reg out_prelude;
  wire out_frame_last = out_position == POSITION_LAST;
  wire out_meta_pop = in_valid && out_frame_last && !out_prelude;
  wire out_emit = in_valid && !out_prelude && !out_meta[META_DUMMY_BIT];
  wire [                 3:0] out_shift = out_position[0] ? out_meta[META_SHIFT1_LSB+:4] :
      out_meta[META_SHIFT0_LSB+:4];
  wire out_scales_full;
  wire out_scales_empty;
  wire [2*SCALE_WIDTH-1:0] out_scales;
  wire [META_COUNT_WIDTH-1:0] out_scales_count;
  wire [SCALE_WIDTH-1:0] out_scale = out_position[0] ? out_scales[SCALE_WIDTH+:SCALE_WIDTH] :
      out_scales[0+:SCALE_WIDTH];

  // Frame descriptions in pipeline order
  snp_fifo #(
      .WIDTH      (META_WIDTH),
      .DEPTH      (META_DEPTH),
      .COUNT_WIDTH(META_COUNT_WIDTH)
  ) u_frames (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (srst),
      .push     (meta_push),
      .push_data(meta_data),
      .full     (out_meta_full),
      .pop      (out_meta_pop),
      .pop_data (out_meta),
      .empty    (out_meta_empty),
      .count    (out_meta_count)
  );

  // Output shifts of the frames, pushed after each frame's last input
  snp_fifo #(
      .WIDTH      (2 * SCALE_WIDTH),
      .DEPTH      (META_DEPTH),
      .COUNT_WIDTH(META_COUNT_WIDTH)
  ) u_scales (
      .clk      (clk),
      .rst_n    (rst_n),
      .test_en  (test_en),
      .clr      (srst),
      .push     (shift_push),
      .push_data(shift_data),
      .full     (out_scales_full),
      .pop      (out_meta_pop),
      .pop_data (out_scales),
      .empty    (out_scales_empty),
      .count    (out_scales_count)
  );

  // Track the output position, skipping what precedes the first frame
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_position <= POSITION_INIT;
      out_prelude  <= 1'b1;
    end else if (srst) begin
      out_position <= POSITION_INIT;
      out_prelude  <= 1'b1;
    end else if (in_valid) begin
      out_position <= out_position + POSITION_ONE;
      if (out_frame_last) begin
        out_prelude <= 1'b0;
      end
    end
  end

  // Divide by 2^scale, rounding half to even
  function signed [ROUNDED_WIDTH-1:0] round_even;
    input signed [DATA_WIDTH-1:0] value;
    input [SCALE_WIDTH-1:0] scale;
    reg signed [DATA_WIDTH-1:0] quotient;
    reg [DATA_WIDTH-1:0] remainder;
    reg [DATA_WIDTH-1:0] half;
    reg up;
    begin
      quotient = value >>> scale;
      remainder = value & ((DATA_ONE << scale) - DATA_ONE);
      half = (DATA_ONE << scale) >> 1;
      up = scale != {SCALE_WIDTH{1'b0}} && (remainder > half || (remainder == half && quotient[0]));
      round_even = {quotient[DATA_WIDTH-1], quotient} + {{DATA_WIDTH{1'b0}}, up};
    end
  endfunction

  function [OUT_WIDTH-1:0] saturate;
    input signed [ROUNDED_WIDTH-1:0] value;
    begin
      if (value > OUT_MAX) begin
        saturate = OUT_MAX[OUT_WIDTH-1:0];
      end else if (value < OUT_MIN) begin
        saturate = OUT_MIN[OUT_WIDTH-1:0];
      end else begin
        saturate = value[OUT_WIDTH-1:0];
      end
    end
  endfunction

  function [8:0] bit_reverse;
    input [8:0] value;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < 9; bit_index = bit_index + 1) begin
        bit_reverse[bit_index] = value[8-bit_index];
      end
    end
  endfunction

  // Output valid, completion and correlation pulses
  wire out_done = out_valid && out_last && !out_inverse;

  // Search windows have no correlation result
  assign cp_pop = out_done && !out_overrun && !out_search;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      done_valid <= 1'b0;
      cp_out_valid <= 1'b0;
    end else if (srst) begin
      out_valid <= 1'b0;
      done_valid <= 1'b0;
      cp_out_valid <= 1'b0;
    end else begin
      out_valid <= out_emit;
      done_valid <= out_done;
      cp_out_valid <= cp_pop && cp_valid;
    end
  end

  // Group gates
  wire fft_word_load = out_emit;
  wire fft_done_load = out_done;
  wire fft_word_clk;
  wire fft_done_clk;

  snp_clk_gate u_gate_word (
      .clk    (clk),
      .en     (fft_word_load),
      .test_en(test_en),
      .gclk   (fft_word_clk)
  );

  snp_clk_gate u_gate_done (
      .clk    (clk),
      .en     (fft_done_load),
      .test_en(test_en),
      .gclk   (fft_done_clk)
  );

  // Output word
  always @(posedge fft_word_clk) begin
    out_bin <= bit_reverse(out_position[9:1]);
    out_ant <= out_position[0];
    out_re <= saturate(round_even(in_re, out_scale));
    out_im <= saturate(round_even(in_im, out_scale));
    out_exp <= EXPONENT_BASE - {2'b00, out_shift} + {3'b000, out_scale};
    out_bank <= out_meta[META_BANK_BIT];
    out_sym <= out_meta[META_SYM_LSB+:4];
    out_gain <= out_meta[META_GAIN_LSB+:5];
    out_overrun <= out_meta[META_OVERRUN_BIT];
    out_inverse <= out_meta[META_INVERSE_BIT];
    out_search <= out_meta[META_SEARCH_BIT];
    out_last <= out_frame_last;
  end

  // Completion of a forward request
  always @(posedge fft_done_clk) begin
    done_bank <= out_bank;
    done_sym <= out_sym;
    done_overrun <= out_overrun;
    done_search <= out_search;
    cp_out_bank <= out_bank;
    cp_out_sym <= out_sym;
    cp_out_re <= cp_re;
    cp_out_im <= cp_im;
  end

  assign busy = out_valid || done_valid || cp_out_valid;

endmodule
