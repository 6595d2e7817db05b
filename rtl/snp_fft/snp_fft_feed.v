// FFT pipeline feeder

module snp_fft_feed (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        srst,
    input  wire        frame_valid,
    input  wire [21:0] frame_data,
    output wire        frame_pop,
    input  wire        word_valid,
    input  wire [63:0] word_data,
    output wire        word_pop,
    output reg         token_valid,
    output reg  [15:0] token_re,
    output reg  [15:0] token_im,
    output reg         token_inverse,
    output wire        meta_push,
    output wire [22:0] meta_data,
    output reg         shift_push,
    output reg  [ 5:0] shift_data,
    output wire        flushing,
    output wire        busy
);

  `include "snp_defs.vh"
  `include "snp_fft_defs.vh"

  localparam integer SAMPLE_WIDTH = SNP_SAMPLE_W;
  localparam integer WIDE_WIDTH = 2 * SAMPLE_WIDTH - 1;
  localparam integer FRAME_WIDTH = 22;

  // Frame word fields
  localparam integer FRAME_SHIFT0_LSB = 0;
  localparam integer FRAME_SHIFT1_LSB = 4;
  localparam integer FRAME_INVERSE_BIT = 19;
  localparam integer FRAME_ZERO_BIT = 20;

  localparam [9:0] COUNT_ONE = 10'd1;
  localparam [9:0] COUNT_LAST = 10'd1023;
  localparam integer MAGNITUDE_WIDTH = SAMPLE_WIDTH - 1;
  localparam integer METRIC_WIDTH = SAMPLE_WIDTH + 1;
  localparam integer BOUND_WIDTH = SNP_FFT_BOUND_W;
  localparam integer SCALE_WIDTH = SNP_FFT_OUT_SHIFT_W;
  localparam [31:0] SAMPLE_MAX_WORD = SNP_FFT_INPUT_MAX;
  localparam [31:0] BOUND_LIMIT_WORD = SNP_FFT_BOUND_LIMIT;
  localparam signed [WIDE_WIDTH-1:0] SAMPLE_MAX = SAMPLE_MAX_WORD[WIDE_WIDTH-1:0];
  localparam signed [WIDE_WIDTH-1:0] SAMPLE_MIN = -SAMPLE_MAX;
  localparam [BOUND_WIDTH-1:0] BOUND_LIMIT = BOUND_LIMIT_WORD[BOUND_WIDTH-1:0];

  reg fft_active;
  reg fft_dummy;
  reg fft_flush_due;
  reg [FRAME_WIDTH-1:0] fft_frame;
  reg [9:0] fft_count;
  reg token_antenna;
  reg token_end;
  reg bound_valid_s2;
  reg [METRIC_WIDTH-1:0] bound_metric_s2;
  reg bound_antenna_s2;
  reg bound_end_s2;
  reg [BOUND_WIDTH-1:0] bound_sum0;
  reg [BOUND_WIDTH-1:0] bound_sum1;
  reg [BOUND_WIDTH-1:0] bound_total0;
  reg [BOUND_WIDTH-1:0] bound_total1;
  reg bound_ready;
  wire fft_zero = fft_frame[FRAME_ZERO_BIT] | fft_dummy;
  wire fft_antenna = fft_count[0];
  wire fft_emit = fft_active && (fft_zero || word_valid);
  wire fft_frame_end = fft_emit && fft_count == COUNT_LAST;
  wire fft_free = !fft_active || fft_frame_end;
  wire fft_load = fft_free && frame_valid;
  wire fft_load_dummy = fft_free && !frame_valid && fft_frame_end && fft_flush_due;

  // Group gates
  wire fft_frame_load = fft_load || fft_load_dummy;
  wire fft_token_load = fft_emit;
  wire fft_bound_load = token_valid;
  wire fft_sum_load = bound_valid_s2 || srst;
  wire fft_frame_clk;
  wire fft_token_clk;
  wire fft_bound_clk;
  wire fft_sum_clk;

  snp_clk_gate u_gate_frame (
      .clk    (clk),
      .en     (fft_frame_load),
      .test_en(test_en),
      .gclk   (fft_frame_clk)
  );

  snp_clk_gate u_gate_token (
      .clk    (clk),
      .en     (fft_token_load),
      .test_en(test_en),
      .gclk   (fft_token_clk)
  );

  snp_clk_gate u_gate_bound (
      .clk    (clk),
      .en     (fft_bound_load),
      .test_en(test_en),
      .gclk   (fft_bound_clk)
  );

  snp_clk_gate u_gate_sum (
      .clk    (clk),
      .en     (fft_sum_load),
      .test_en(test_en),
      .gclk   (fft_sum_clk)
  );

  // Sequence frames, flushing after a real frame when no frame follows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_active <= 1'b0;
      fft_dummy <= 1'b0;
      fft_flush_due <= 1'b0;
      fft_count <= 10'd0;
    end else if (srst) begin
      fft_active <= 1'b0;
      fft_dummy <= 1'b0;
      fft_flush_due <= 1'b0;
      fft_count <= 10'd0;
    end else begin
      if (fft_emit) begin
        fft_count <= fft_count + COUNT_ONE;
      end
      if (fft_load) begin
        fft_active <= 1'b1;
        fft_dummy <= 1'b0;
        fft_flush_due <= 1'b1;
      end else if (fft_load_dummy) begin
        fft_active <= 1'b1;
        fft_dummy <= 1'b1;
        fft_flush_due <= 1'b0;
      end else if (fft_frame_end) begin
        fft_active <= 1'b0;
        fft_dummy  <= 1'b0;
      end
    end
  end

  // Frame description, read only while a frame is active
  always @(posedge fft_frame_clk) begin
    fft_frame <= fft_load ? frame_data : {FRAME_WIDTH{1'b0}};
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

  always @(posedge fft_token_clk) begin
    token_re <= fft_zero ? {SAMPLE_WIDTH{1'b0}} : saturate(fft_shifted_re);
    token_im <= fft_zero ? {SAMPLE_WIDTH{1'b0}} : saturate(fft_shifted_im);
    token_inverse <= fft_frame[FRAME_INVERSE_BIT];
    token_antenna <= fft_antenna;
    token_end <= fft_frame_end;
  end

  // Bound each token's magnitude by max + min / 2, doubled
  wire [MAGNITUDE_WIDTH-1:0] bound_abs_re = token_re[SAMPLE_WIDTH-1] ?
      -token_re[MAGNITUDE_WIDTH-1:0] : token_re[MAGNITUDE_WIDTH-1:0];
  wire [MAGNITUDE_WIDTH-1:0] bound_abs_im = token_im[SAMPLE_WIDTH-1] ?
      -token_im[MAGNITUDE_WIDTH-1:0] : token_im[MAGNITUDE_WIDTH-1:0];
  wire bound_re_larger = bound_abs_re > bound_abs_im;
  wire [MAGNITUDE_WIDTH-1:0] bound_larger = bound_re_larger ? bound_abs_re : bound_abs_im;
  wire [MAGNITUDE_WIDTH-1:0] bound_smaller = bound_re_larger ? bound_abs_im : bound_abs_re;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_valid_s2 <= 1'b0;
    end else if (srst) begin
      bound_valid_s2 <= 1'b0;
    end else begin
      bound_valid_s2 <= token_valid;
    end
  end

  always @(posedge fft_bound_clk) begin
    bound_metric_s2 <= {1'b0, bound_larger, 1'b0} + {2'b00, bound_smaller};
    bound_antenna_s2 <= token_antenna;
    bound_end_s2 <= token_end;
  end

  // Sum the bound per antenna and hand it over at the end of every frame
  wire [BOUND_WIDTH-1:0] bound_metric_wide = {
    {(BOUND_WIDTH - METRIC_WIDTH) {1'b0}}, bound_metric_s2
  };
  wire [BOUND_WIDTH-1:0] bound_next0 = bound_sum0 + (bound_antenna_s2 ? {BOUND_WIDTH{1'b0}} :
      bound_metric_wide);
  wire [BOUND_WIDTH-1:0] bound_next1 = bound_sum1 + (bound_antenna_s2 ? bound_metric_wide :
      {BOUND_WIDTH{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_ready <= 1'b0;
    end else if (srst) begin
      bound_ready <= 1'b0;
    end else begin
      bound_ready <= bound_valid_s2 && bound_end_s2;
    end
  end

  always @(posedge fft_sum_clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_sum0   <= {BOUND_WIDTH{1'b0}};
      bound_sum1   <= {BOUND_WIDTH{1'b0}};
      bound_total0 <= {BOUND_WIDTH{1'b0}};
      bound_total1 <= {BOUND_WIDTH{1'b0}};
    end else if (srst) begin
      bound_sum0   <= {BOUND_WIDTH{1'b0}};
      bound_sum1   <= {BOUND_WIDTH{1'b0}};
      bound_total0 <= {BOUND_WIDTH{1'b0}};
      bound_total1 <= {BOUND_WIDTH{1'b0}};
    end else if (bound_end_s2) begin
      bound_sum0   <= {BOUND_WIDTH{1'b0}};
      bound_sum1   <= {BOUND_WIDTH{1'b0}};
      bound_total0 <= bound_next0;
      bound_total1 <= bound_next1;
    end else begin
      bound_sum0 <= bound_next0;
      bound_sum1 <= bound_next1;
    end
  end

  // Pick the smallest output shift whose threshold lies above the bound
  function [SCALE_WIDTH-1:0] output_shift;
    input [BOUND_WIDTH-1:0] bound;
    integer step;
    begin
      output_shift = {SCALE_WIDTH{1'b0}};
      for (step = 0; step < SNP_FFT_OUT_SHIFT_MAX; step = step + 1) begin
        if ((bound >> (SNP_FFT_BOUND_STEP + step)) >= BOUND_LIMIT) begin
          output_shift = output_shift + 1'b1;
        end
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_push <= 1'b0;
    end else if (srst) begin
      shift_push <= 1'b0;
    end else begin
      shift_push <= bound_ready;
    end
  end

  always @(posedge clk) begin
    if (bound_ready) begin
      shift_data <= {output_shift(bound_total1), output_shift(bound_total0)};
    end
  end

  assign flushing = fft_active && fft_dummy;
  assign busy = fft_active || token_valid || bound_valid_s2 || bound_ready || shift_push;

endmodule
