// Front-end sample path

module snp_fe_path (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        fe_issue_s1,
    input  wire [47:0] fe_adc_s1,
    input  wire [10:0] fe_addr_s2,
    input  wire [ 3:0] fe_dc_shift_s2,
    input  wire [ 4:0] fe_iq_step_s2,
    input  wire        fe_iq_enable_s2,
    input  wire        fe_iq_freeze_s2,
    input  wire [ 2:0] fe_tag_s2,
    input  wire        fe_land_s2,
    input  wire [ 5:0] fe_land_step_s2,
    input  wire [15:0] fe_cos,
    input  wire [15:0] fe_sin,
    output reg         fe_pss_valid,
    output reg  [63:0] fe_pss_data,
    output reg         fe_buf_we,
    output reg  [10:0] fe_buf_addr,
    output reg  [63:0] fe_buf_wdata,
    output reg         fe_meas_valid_s13,
    output reg         fe_meas_ant_s13,
    output reg  [ 2:0] fe_meas_tag_s13,
    output reg  [14:0] fe_meas_peak_s13,
    output reg  [15:0] fe_meas_power_s13,
    output wire        fe_path_busy
);

  `include "snp_defs.vh"

  localparam integer ACC_W = 32;
  localparam integer IQ_W = 32;
  localparam integer PRODUCT_W = 2 * SNP_SAMPLE_W;
  localparam integer SUM_W = PRODUCT_W + 2;
  localparam integer DIFF_W = ACC_W + 1;
  localparam integer ROUND_W = ACC_W - 11;
  localparam integer POWER_SRC_W = 8;
  localparam integer POWER_SQ_W = 2 * POWER_SRC_W;
  localparam integer UPDATE_W = PRODUCT_W + 2;
  localparam [2:0] TAG_NONE = 3'd0;
  localparam signed [SUM_W-1:0] ROUND_15 = 34'sd16384;
  localparam signed [ACC_W:0] ROUND_12 = 33'sd2048;
  localparam signed [UPDATE_W-1:0] IQ_HIGH = 34'sd536870912;
  localparam signed [UPDATE_W-1:0] IQ_LOW = -34'sd536870912;
  localparam [14:0] MAGNITUDE_MAX = 15'd32767;
  localparam integer STEP_W = SNP_GAIN_W + 1;
  localparam integer FACTOR_W = 16;
  localparam integer SCALED_W = ACC_W + FACTOR_W;
  localparam integer SHIFT_W = 5;
  localparam [SHIFT_W-1:0] FACTOR_SHIFT = 5'd14;
  localparam [2:0] SCALE_IDLE = 3'd0;
  localparam [2:0] SCALE_A0_I = 3'd1;
  localparam [2:0] SCALE_A0_Q = 3'd2;
  localparam [2:0] SCALE_A1_I = 3'd3;
  localparam [2:0] SCALE_A1_Q = 3'd4;
  localparam signed [SCALED_W:0] ACC_HIGH = 49'sd2147483647;
  localparam signed [SCALED_W:0] ACC_LOW = -49'sd2147483648;

  // Call these functions from continuous assignments only. The Yosys slang frontend turns the
  // inputs of a function called from more than one clocked block into conflicting registers.

  // Saturate to 16 bits
  function signed [15:0] sat16;
    input signed [SUM_W-1:0] value;
    begin
      if (value > 34'sd32767) begin
        sat16 = 16'sh7fff;
      end else if (value < -34'sd32768) begin
        sat16 = -16'sh8000;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

  // Sign-extend a product
  function signed [SUM_W-1:0] widen;
    input signed [PRODUCT_W-1:0] value;
    begin
      widen = {{(SUM_W - PRODUCT_W) {value[PRODUCT_W-1]}}, value};
    end
  endfunction

  // Magnitude limited to 15 bits
  function [14:0] magnitude;
    input signed [15:0] value;
    reg [15:0] absolute;
    begin
      absolute  = value[15] ? -value : value;
      magnitude = absolute[15] ? MAGNITUDE_MAX : absolute[14:0];
    end
  endfunction

  // Antenna slots, antenna 0 then antenna 1. A second copy of the valid
  // flag loads half of the next stage, because one flag would drive about
  // 300 register enables. Both copies are kept, or synthesis merges them.
  reg fe_slot_pending;
  reg fe_valid_s2;
  reg fe_load_s2;
  reg fe_ant_s2;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_slot_pending <= 1'b0;
      fe_valid_s2     <= 1'b0;
      fe_ant_s2       <= 1'b0;
    end else begin
      fe_slot_pending <= fe_issue_s1;
      fe_valid_s2     <= fe_issue_s1 | fe_slot_pending;
      fe_ant_s2       <= fe_slot_pending;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_load_s2 <= 1'b0;
    end else begin
      fe_load_s2 <= fe_issue_s1 | fe_slot_pending;
    end
  end

  // Loop state per antenna
  reg signed [ACC_W-1:0] fe_dc_acc_i[0:1];
  reg signed [ACC_W-1:0] fe_dc_acc_q[0:1];
  reg signed [IQ_W-1:0] fe_iq_w_re[0:1];
  reg signed [IQ_W-1:0] fe_iq_w_im[0:1];
  reg signed [IQ_W-1:0] fe_iq_n_re[0:1];
  reg signed [IQ_W-1:0] fe_iq_n_im[0:1];

  // Select the antenna's sample and DC estimate a cycle ahead. Antenna 1
  // follows antenna 0 by one cycle, and an estimate is written back two cycles
  // after its read, long before the antenna's next sample, so the early read
  // sees the same value. The antenna select then drives registers only.
  reg signed [SNP_SAMPLE_W-1:0] fe_x_i_s2;
  reg signed [SNP_SAMPLE_W-1:0] fe_x_q_s2;
  reg signed [ACC_W-1:0] fe_acc_i_s2;
  reg signed [ACC_W-1:0] fe_acc_q_s2;
  wire [11:0] fe_adc_i_s1 = fe_slot_pending ? fe_adc_s1[35:24] : fe_adc_s1[11:0];
  wire [11:0] fe_adc_q_s1 = fe_slot_pending ? fe_adc_s1[47:36] : fe_adc_s1[23:12];

  always @(posedge clk) begin
    if (fe_issue_s1 || fe_slot_pending) begin
      fe_x_i_s2   <= {fe_adc_i_s1, 4'd0};
      fe_x_q_s2   <= {fe_adc_q_s1, 4'd0};
      fe_acc_i_s2 <= fe_dc_acc_i[fe_slot_pending];
      fe_acc_q_s2 <= fe_dc_acc_q[fe_slot_pending];
    end
  end

  // DC estimate rounding and error
  wire signed [DIFF_W-1:0] fe_acc_long_i = {fe_acc_i_s2[ACC_W-1], fe_acc_i_s2};
  wire signed [DIFF_W-1:0] fe_acc_long_q = {fe_acc_q_s2[ACC_W-1], fe_acc_q_s2};
  wire signed [DIFF_W-1:0] fe_acc_round_i = fe_acc_long_i + ROUND_12;
  wire signed [DIFF_W-1:0] fe_acc_round_q = fe_acc_long_q + ROUND_12;
  wire signed [DIFF_W-1:0] fe_x_long_s2_i = {{(DIFF_W - SNP_SAMPLE_W) {fe_x_i_s2[15]}}, fe_x_i_s2};
  wire signed [DIFF_W-1:0] fe_x_long_s2_q = {{(DIFF_W - SNP_SAMPLE_W) {fe_x_q_s2[15]}}, fe_x_q_s2};
  wire signed [DIFF_W-1:0] fe_x_wide_i = fe_x_long_s2_i <<< 12;
  wire signed [DIFF_W-1:0] fe_x_wide_q = fe_x_long_s2_q <<< 12;

  reg fe_valid_s3;
  reg fe_ant_s3;
  reg [2:0] fe_tag_s3;
  reg [3:0] fe_shift_s3;
  reg fe_iq_enable_s3;
  reg fe_iq_freeze_s3;
  reg [4:0] fe_iq_step_s3;
  reg signed [SNP_SAMPLE_W-1:0] fe_x_i_s3;
  reg signed [SNP_SAMPLE_W-1:0] fe_x_q_s3;
  reg signed [ROUND_W-1:0] fe_dc_i_s3;
  reg signed [ROUND_W-1:0] fe_dc_q_s3;
  reg signed [DIFF_W-1:0] fe_err_i_s3;
  reg signed [DIFF_W-1:0] fe_err_q_s3;
  reg signed [ACC_W-1:0] fe_acc_i_s3;
  reg signed [ACC_W-1:0] fe_acc_q_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s3 <= 1'b0;
      fe_ant_s3   <= 1'b0;
      fe_tag_s3   <= TAG_NONE;
    end else begin
      fe_valid_s3 <= fe_valid_s2;
      fe_ant_s3   <= fe_ant_s2;
      fe_tag_s3   <= fe_tag_s2;
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s2) begin
      fe_shift_s3     <= fe_dc_shift_s2;
      fe_iq_enable_s3 <= fe_iq_enable_s2;
      fe_iq_freeze_s3 <= fe_iq_freeze_s2;
      fe_iq_step_s3   <= fe_iq_step_s2;
      fe_x_i_s3       <= fe_x_i_s2;
      fe_x_q_s3       <= fe_x_q_s2;
      fe_dc_i_s3      <= fe_acc_round_i[ACC_W:12];
      fe_dc_q_s3      <= fe_acc_round_q[ACC_W:12];
    end
    if (fe_load_s2) begin
      fe_err_i_s3 <= fe_x_wide_i - fe_acc_long_i;
      fe_err_q_s3 <= fe_x_wide_q - fe_acc_long_q;
      fe_acc_i_s3 <= fe_acc_i_s2;
      fe_acc_q_s3 <= fe_acc_q_s2;
    end
  end

  // Remove DC and update the estimate
  wire signed [SUM_W-1:0] fe_x_long_i = {{(SUM_W - SNP_SAMPLE_W) {fe_x_i_s3[15]}}, fe_x_i_s3};
  wire signed [SUM_W-1:0] fe_x_long_q = {{(SUM_W - SNP_SAMPLE_W) {fe_x_q_s3[15]}}, fe_x_q_s3};
  wire signed [SUM_W-1:0] fe_dc_long_i = {{(SUM_W - ROUND_W) {fe_dc_i_s3[ROUND_W-1]}}, fe_dc_i_s3};
  wire signed [SUM_W-1:0] fe_y_wide_i = fe_x_long_i - fe_dc_long_i;
  wire signed [SUM_W-1:0] fe_dc_long_q = {{(SUM_W - ROUND_W) {fe_dc_q_s3[ROUND_W-1]}}, fe_dc_q_s3};
  wire signed [SUM_W-1:0] fe_y_wide_q = fe_x_long_q - fe_dc_long_q;
  wire signed [SNP_SAMPLE_W-1:0] fe_y_sat_i = sat16(fe_y_wide_i);
  wire signed [SNP_SAMPLE_W-1:0] fe_y_sat_q = sat16(fe_y_wide_q);
  wire dc_bypass_s3 = fe_shift_s3 == 4'd0;
  wire signed [DIFF_W-1:0] fe_step_i_s3 = fe_err_i_s3 >>> fe_shift_s3;
  wire signed [DIFF_W-1:0] fe_step_q_s3 = fe_err_q_s3 >>> fe_shift_s3;
  wire signed [ACC_W-1:0] fe_acc_next_i = fe_acc_i_s3 + fe_step_i_s3[ACC_W-1:0];
  wire signed [ACC_W-1:0] fe_acc_next_q = fe_acc_q_s3 + fe_step_q_s3[ACC_W-1:0];

  // Scale the four DC estimates by a gain step that landed on the sample.
  // The DC offset enters ahead of the transceiver gain, so it steps with the
  // gain. The landing sample itself still uses the old estimate, because the
  // landing is known only when the sample arrives. The four products go
  // through one multiplier in the cycles after the sample's own updates and
  // are all written before the next sample reads them, 8 cycles later.
  reg [2:0] fe_scale_issue;
  reg [2:0] fe_scale_wait;
  reg [2:0] fe_scale_done;
  reg signed [STEP_W-1:0] fe_scale_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_scale_issue <= SCALE_IDLE;
      fe_scale_wait  <= SCALE_IDLE;
      fe_scale_done  <= SCALE_IDLE;
    end else begin
      if (fe_valid_s2 && fe_ant_s2 && fe_land_s2) begin
        fe_scale_issue <= SCALE_A0_I;
      end else if (fe_scale_issue == SCALE_A1_Q) begin
        fe_scale_issue <= SCALE_IDLE;
      end else if (fe_scale_issue != SCALE_IDLE) begin
        fe_scale_issue <= fe_scale_issue + 1'b1;
      end
      fe_scale_wait <= fe_scale_issue;
      fe_scale_done <= fe_scale_wait;
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s2 && fe_ant_s2 && fe_land_s2) begin
      fe_scale_step <= fe_land_step_s2;
    end
  end

  // Factor round(2^14 2^(r/4)) for the step 4q + r, and shift 14 - q
  reg signed [ACC_W-1:0] fe_scale_operand;
  reg signed [FACTOR_W-1:0] fe_scale_factor;

  always @(*) begin
    case (fe_scale_issue)
      SCALE_A0_Q: fe_scale_operand = fe_dc_acc_q[0];
      SCALE_A1_I: fe_scale_operand = fe_dc_acc_i[1];
      SCALE_A1_Q: fe_scale_operand = fe_dc_acc_q[1];
      default: fe_scale_operand = fe_dc_acc_i[0];
    endcase
    case (fe_scale_step[1:0])
      2'd1: fe_scale_factor = 16'sd19484;
      2'd2: fe_scale_factor = 16'sd23170;
      2'd3: fe_scale_factor = 16'sd27554;
      default: fe_scale_factor = 16'sd16384;
    endcase
  end

  wire signed [SCALED_W-1:0] fe_scale_product;

  snp_mul #(
      .A_WIDTH(ACC_W),
      .B_WIDTH(FACTOR_W)
  ) u_mul_dc_scale (
      .clk(clk),
      .a  (fe_scale_operand),
      .b  (fe_scale_factor),
      .p  (fe_scale_product)
  );

  // Round, shift and saturate the product
  wire [SHIFT_W-1:0] fe_scale_shift = FACTOR_SHIFT - {{(SHIFT_W - STEP_W + 2) {fe_scale_step[STEP_W-1]}}, fe_scale_step[STEP_W-1:2]};
  wire signed [SCALED_W:0] fe_scale_half = $signed(
      {{SCALED_W{1'b0}}, 1'b1} << (fe_scale_shift - 1'b1)
  );
  wire signed [SCALED_W:0] fe_scale_sum = {fe_scale_product[SCALED_W-1], fe_scale_product} + fe_scale_half;
  wire signed [SCALED_W:0] fe_scale_shifted = fe_scale_sum >>> fe_scale_shift;
  wire signed [ACC_W-1:0] fe_scaled = fe_scale_shifted > ACC_HIGH ? ACC_HIGH[ACC_W-1:0] :
      (fe_scale_shifted < ACC_LOW ? ACC_LOW[ACC_W-1:0] : fe_scale_shifted[ACC_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_acc_i[0] <= {ACC_W{1'b0}};
      fe_dc_acc_i[1] <= {ACC_W{1'b0}};
      fe_dc_acc_q[0] <= {ACC_W{1'b0}};
      fe_dc_acc_q[1] <= {ACC_W{1'b0}};
    end else if (fe_valid_s3) begin
      fe_dc_acc_i[fe_ant_s3] <= dc_bypass_s3 ? {ACC_W{1'b0}} : fe_acc_next_i;
      fe_dc_acc_q[fe_ant_s3] <= dc_bypass_s3 ? {ACC_W{1'b0}} : fe_acc_next_q;
    end else begin
      case (fe_scale_done)
        SCALE_A0_I: fe_dc_acc_i[0] <= fe_scaled;
        SCALE_A0_Q: fe_dc_acc_q[0] <= fe_scaled;
        SCALE_A1_I: fe_dc_acc_i[1] <= fe_scaled;
        SCALE_A1_Q: fe_dc_acc_q[1] <= fe_scaled;
        default: ;
      endcase
    end
  end

  reg                           fe_valid_s4;
  reg                           fe_ant_s4;
  reg        [             2:0] fe_tag_s4;
  reg                           fe_iq_enable_s4;
  reg                           fe_iq_freeze_s4;
  reg        [             4:0] fe_iq_step_s4;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_i_s4;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_q_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s4 <= 1'b0;
      fe_ant_s4   <= 1'b0;
      fe_tag_s4   <= TAG_NONE;
    end else begin
      fe_valid_s4 <= fe_valid_s3;
      fe_ant_s4   <= fe_ant_s3;
      fe_tag_s4   <= fe_tag_s3;
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s3) begin
      fe_iq_enable_s4 <= fe_iq_enable_s3;
      fe_iq_freeze_s4 <= fe_iq_freeze_s3;
      fe_iq_step_s4   <= fe_iq_step_s3;
      fe_y_i_s4       <= dc_bypass_s3 ? fe_x_i_s3 : fe_y_sat_i;
      fe_y_q_s4       <= dc_bypass_s3 ? fe_x_q_s3 : fe_y_sat_q;
    end
  end

  // IQ correction products. The coefficient in use is read a stage early,
  // because the antenna's own coefficient is written only in its next sample.
  reg signed [SNP_SAMPLE_W-1:0] fe_w16_re_s4;
  reg signed [SNP_SAMPLE_W-1:0] fe_w16_im_s4;

  always @(posedge clk) begin
    if (fe_valid_s3) begin
      fe_w16_re_s4 <= fe_iq_w_re[fe_ant_s3][30:15];
      fe_w16_im_s4 <= fe_iq_w_im[fe_ant_s3][30:15];
    end
  end

  wire signed [PRODUCT_W-1:0] fe_wr_yi_s6;
  wire signed [PRODUCT_W-1:0] fe_wi_yq_s6;
  wire signed [PRODUCT_W-1:0] fe_wi_yi_s6;
  wire signed [PRODUCT_W-1:0] fe_wr_yq_s6;

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wr_yi (
      .clk(clk),
      .a  (fe_w16_re_s4),
      .b  (fe_y_i_s4),
      .p  (fe_wr_yi_s6)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wi_yq (
      .clk(clk),
      .a  (fe_w16_im_s4),
      .b  (fe_y_q_s4),
      .p  (fe_wi_yq_s6)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wi_yi (
      .clk(clk),
      .a  (fe_w16_im_s4),
      .b  (fe_y_i_s4),
      .p  (fe_wi_yi_s6)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wr_yq (
      .clk(clk),
      .a  (fe_w16_re_s4),
      .b  (fe_y_q_s4),
      .p  (fe_wr_yq_s6)
  );

  reg                           fe_valid_s5;
  reg                           fe_ant_s5;
  reg        [             2:0] fe_tag_s5;
  reg                           fe_iq_enable_s5;
  reg                           fe_iq_freeze_s5;
  reg        [             4:0] fe_iq_step_s5;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_i_s5;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_q_s5;
  reg                           fe_valid_s6;
  reg                           fe_ant_s6;
  reg        [             2:0] fe_tag_s6;
  reg                           fe_iq_enable_s6;
  reg                           fe_iq_freeze_s6;
  reg        [             4:0] fe_iq_step_s6;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_i_s6;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_q_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s5 <= 1'b0;
      fe_ant_s5   <= 1'b0;
      fe_tag_s5   <= TAG_NONE;
      fe_valid_s6 <= 1'b0;
      fe_ant_s6   <= 1'b0;
      fe_tag_s6   <= TAG_NONE;
    end else begin
      fe_valid_s5 <= fe_valid_s4;
      fe_ant_s5   <= fe_ant_s4;
      fe_tag_s5   <= fe_tag_s4;
      fe_valid_s6 <= fe_valid_s5;
      fe_ant_s6   <= fe_ant_s5;
      fe_tag_s6   <= fe_tag_s5;
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s4) begin
      fe_iq_enable_s5 <= fe_iq_enable_s4;
      fe_iq_freeze_s5 <= fe_iq_freeze_s4;
      fe_iq_step_s5   <= fe_iq_step_s4;
      fe_y_i_s5       <= fe_y_i_s4;
      fe_y_q_s5       <= fe_y_q_s4;
    end
    if (fe_valid_s5) begin
      fe_iq_enable_s6 <= fe_iq_enable_s5;
      fe_iq_freeze_s6 <= fe_iq_freeze_s5;
      fe_iq_step_s6   <= fe_iq_step_s5;
      fe_y_i_s6       <= fe_y_i_s5;
      fe_y_q_s6       <= fe_y_q_s5;
    end
  end

  // Sum the correction terms with rounding
  reg                           fe_valid_s7;
  reg                           fe_ant_s7;
  reg        [             2:0] fe_tag_s7;
  reg                           fe_iq_enable_s7;
  reg                           fe_iq_freeze_s7;
  reg        [             4:0] fe_iq_step_s7;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_i_s7;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_q_s7;
  reg signed [       SUM_W-1:0] fe_corr_i_s7;
  reg signed [       SUM_W-1:0] fe_corr_q_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s7 <= 1'b0;
      fe_ant_s7   <= 1'b0;
      fe_tag_s7   <= TAG_NONE;
    end else begin
      fe_valid_s7 <= fe_valid_s6;
      fe_ant_s7   <= fe_ant_s6;
      fe_tag_s7   <= fe_tag_s6;
    end
  end

  wire signed [SUM_W-1:0] fe_corr_i_s6 = widen(fe_wr_yi_s6) + widen(fe_wi_yq_s6) + ROUND_15;
  wire signed [SUM_W-1:0] fe_corr_q_s6 = widen(fe_wi_yi_s6) - widen(fe_wr_yq_s6) + ROUND_15;

  always @(posedge clk) begin
    if (fe_valid_s6) begin
      fe_iq_enable_s7 <= fe_iq_enable_s6;
      fe_iq_freeze_s7 <= fe_iq_freeze_s6;
      fe_iq_step_s7   <= fe_iq_step_s6;
      fe_y_i_s7       <= fe_y_i_s6;
      fe_y_q_s7       <= fe_y_q_s6;
      fe_corr_i_s7    <= fe_corr_i_s6;
      fe_corr_q_s7    <= fe_corr_q_s6;
    end
  end

  // Apply the correction
  wire signed [SUM_W-1:0] fe_y_long_i = {{(SUM_W - SNP_SAMPLE_W) {fe_y_i_s7[15]}}, fe_y_i_s7};
  wire signed [SUM_W-1:0] fe_y_long_q = {{(SUM_W - SNP_SAMPLE_W) {fe_y_q_s7[15]}}, fe_y_q_s7};
  wire signed [SUM_W-1:0] fe_z_wide_i = fe_y_long_i + (fe_corr_i_s7 >>> 15);
  wire signed [SUM_W-1:0] fe_z_wide_q = fe_y_long_q + (fe_corr_q_s7 >>> 15);
  wire signed [SNP_SAMPLE_W-1:0] fe_z_sat_i = sat16(fe_z_wide_i);
  wire signed [SNP_SAMPLE_W-1:0] fe_z_sat_q = sat16(fe_z_wide_q);

  reg fe_valid_s8;
  reg fe_ant_s8;
  reg [2:0] fe_tag_s8;
  reg fe_iq_enable_s8;
  reg fe_iq_freeze_s8;
  reg [4:0] fe_iq_step_s8;
  reg signed [SNP_SAMPLE_W-1:0] fe_z_i_s8;
  reg signed [SNP_SAMPLE_W-1:0] fe_z_q_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s8 <= 1'b0;
      fe_ant_s8   <= 1'b0;
      fe_tag_s8   <= TAG_NONE;
    end else begin
      fe_valid_s8 <= fe_valid_s7;
      fe_ant_s8   <= fe_ant_s7;
      fe_tag_s8   <= fe_tag_s7;
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s7) begin
      fe_iq_enable_s8 <= fe_iq_enable_s7;
      fe_iq_freeze_s8 <= fe_iq_freeze_s7;
      fe_iq_step_s8   <= fe_iq_step_s7;
      fe_z_i_s8       <= fe_iq_enable_s7 ? fe_z_sat_i : fe_y_i_s7;
      fe_z_q_s8       <= fe_iq_enable_s7 ? fe_z_sat_q : fe_y_q_s7;
    end
  end

  // Tap to the search path
  reg [31:0] fe_pss_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pss_valid <= 1'b0;
      fe_pss_data  <= {SNP_PAIR_W{1'b0}};
      fe_pss_hold  <= 32'd0;
    end else begin
      fe_pss_valid <= fe_valid_s8 && fe_ant_s8;
      if (fe_valid_s8 && !fe_ant_s8) begin
        fe_pss_hold <= {fe_z_q_s8, fe_z_i_s8};
      end
      if (fe_valid_s8 && fe_ant_s8) begin
        fe_pss_data <= {fe_z_q_s8, fe_z_i_s8, fe_pss_hold};
      end
    end
  end

  // Derotation, IQ error and power products
  wire signed [POWER_SRC_W-1:0] fe_p_i_s8 = fe_z_i_s8[15:8];
  wire signed [POWER_SRC_W-1:0] fe_p_q_s8 = fe_z_q_s8[15:8];
  wire signed [  PRODUCT_W-1:0] fe_zi_c_s10;
  wire signed [  PRODUCT_W-1:0] fe_zq_s_s10;
  wire signed [  PRODUCT_W-1:0] fe_zq_c_s10;
  wire signed [  PRODUCT_W-1:0] fe_zi_s_s10;
  wire signed [  PRODUCT_W-1:0] fe_zi_zi_s10;
  wire signed [  PRODUCT_W-1:0] fe_zq_zq_s10;
  wire signed [  PRODUCT_W-1:0] fe_zi_zq_s10;
  wire signed [ POWER_SQ_W-1:0] fe_pi_sq_s10;
  wire signed [ POWER_SQ_W-1:0] fe_pq_sq_s10;

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_c (
      .clk(clk),
      .a  (fe_z_i_s8),
      .b  (fe_cos),
      .p  (fe_zi_c_s10)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zq_s (
      .clk(clk),
      .a  (fe_z_q_s8),
      .b  (fe_sin),
      .p  (fe_zq_s_s10)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zq_c (
      .clk(clk),
      .a  (fe_z_q_s8),
      .b  (fe_cos),
      .p  (fe_zq_c_s10)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_s (
      .clk(clk),
      .a  (fe_z_i_s8),
      .b  (fe_sin),
      .p  (fe_zi_s_s10)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_zi (
      .clk(clk),
      .a  (fe_z_i_s8),
      .b  (fe_z_i_s8),
      .p  (fe_zi_zi_s10)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zq_zq (
      .clk(clk),
      .a  (fe_z_q_s8),
      .b  (fe_z_q_s8),
      .p  (fe_zq_zq_s10)
  );

  snp_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_zq (
      .clk(clk),
      .a  (fe_z_i_s8),
      .b  (fe_z_q_s8),
      .p  (fe_zi_zq_s10)
  );

  snp_mul #(
      .A_WIDTH(POWER_SRC_W),
      .B_WIDTH(POWER_SRC_W)
  ) u_mul_power_i (
      .clk(clk),
      .a  (fe_p_i_s8),
      .b  (fe_p_i_s8),
      .p  (fe_pi_sq_s10)
  );

  snp_mul #(
      .A_WIDTH(POWER_SRC_W),
      .B_WIDTH(POWER_SRC_W)
  ) u_mul_power_q (
      .clk(clk),
      .a  (fe_p_q_s8),
      .b  (fe_p_q_s8),
      .p  (fe_pq_sq_s10)
  );

  reg       fe_valid_s9;
  reg       fe_ant_s9;
  reg [2:0] fe_tag_s9;
  reg       fe_iq_enable_s9;
  reg       fe_iq_freeze_s9;
  reg [4:0] fe_iq_step_s9;
  reg       fe_valid_s10;
  reg       fe_load_s10;
  reg       fe_ant_s10;
  reg [2:0] fe_tag_s10;
  reg       fe_iq_enable_s10;
  reg       fe_iq_freeze_s10;
  reg [4:0] fe_iq_step_s10;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s9  <= 1'b0;
      fe_ant_s9    <= 1'b0;
      fe_tag_s9    <= TAG_NONE;
      fe_valid_s10 <= 1'b0;
      fe_ant_s10   <= 1'b0;
      fe_tag_s10   <= TAG_NONE;
    end else begin
      fe_valid_s9  <= fe_valid_s8;
      fe_ant_s9    <= fe_ant_s8;
      fe_tag_s9    <= fe_tag_s8;
      fe_valid_s10 <= fe_valid_s9;
      fe_ant_s10   <= fe_ant_s9;
      fe_tag_s10   <= fe_tag_s9;
    end
  end

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_load_s10 <= 1'b0;
    end else begin
      fe_load_s10 <= fe_valid_s9;
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s8) begin
      fe_iq_enable_s9 <= fe_iq_enable_s8;
      fe_iq_freeze_s9 <= fe_iq_freeze_s8;
      fe_iq_step_s9   <= fe_iq_step_s8;
    end
    if (fe_valid_s9) begin
      fe_iq_enable_s10 <= fe_iq_enable_s9;
      fe_iq_freeze_s10 <= fe_iq_freeze_s9;
      fe_iq_step_s10   <= fe_iq_step_s9;
    end
  end

  // Combine products
  reg                         fe_valid_s11;
  reg                         fe_ant_s11;
  reg        [           2:0] fe_tag_s11;
  reg                         fe_iq_enable_s11;
  reg                         fe_iq_freeze_s11;
  reg        [           4:0] fe_iq_step_s11;
  reg signed [     SUM_W-1:0] fe_rot_i_s11;
  reg signed [     SUM_W-1:0] fe_rot_q_s11;
  reg signed [  UPDATE_W-1:0] fe_err_re_s11;
  reg signed [  UPDATE_W-1:0] fe_err_im_s11;
  reg        [POWER_SQ_W-1:0] fe_power_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s11 <= 1'b0;
      fe_ant_s11   <= 1'b0;
      fe_tag_s11   <= TAG_NONE;
    end else begin
      fe_valid_s11 <= fe_valid_s10;
      fe_ant_s11   <= fe_ant_s10;
      fe_tag_s11   <= fe_tag_s10;
    end
  end

  wire signed [   SUM_W-1:0] fe_rot_i_s10 = widen(fe_zi_c_s10) + widen(fe_zq_s_s10) + ROUND_15;
  wire signed [   SUM_W-1:0] fe_rot_q_s10 = widen(fe_zq_c_s10) - widen(fe_zi_s_s10) + ROUND_15;
  wire signed [UPDATE_W-1:0] fe_err_re_s10 = widen(fe_zi_zi_s10) - widen(fe_zq_zq_s10);

  always @(posedge clk) begin
    if (fe_valid_s10) begin
      fe_iq_enable_s11 <= fe_iq_enable_s10;
      fe_iq_freeze_s11 <= fe_iq_freeze_s10;
      fe_iq_step_s11   <= fe_iq_step_s10;
      fe_rot_i_s11     <= fe_rot_i_s10;
      fe_rot_q_s11     <= fe_rot_q_s10;
      fe_power_s11     <= fe_pi_sq_s10 + fe_pq_sq_s10;
      fe_err_re_s11    <= fe_err_re_s10;
      fe_err_im_s11    <= {fe_zi_zq_s10[PRODUCT_W-1], fe_zi_zq_s10, 1'b0};
    end
  end

  // Step the IQ coefficient, read a stage early for the same reason. The
  // copy of the valid flag splits the enables of this stage.
  reg signed [IQ_W-1:0] fe_w_re_now;
  reg signed [IQ_W-1:0] fe_w_im_now;

  always @(posedge clk) begin
    if (fe_load_s10) begin
      fe_w_re_now <= fe_iq_w_re[fe_ant_s10];
      fe_w_im_now <= fe_iq_w_im[fe_ant_s10];
    end
  end

  wire signed [UPDATE_W-1:0] fe_w_re_s11 = {{(UPDATE_W - IQ_W) {fe_w_re_now[IQ_W-1]}}, fe_w_re_now};
  wire signed [UPDATE_W-1:0] fe_w_im_s11 = {{(UPDATE_W - IQ_W) {fe_w_im_now[IQ_W-1]}}, fe_w_im_now};
  wire signed [UPDATE_W-1:0] fe_delta_re_s11 = fe_err_re_s11 >>> fe_iq_step_s11;
  wire signed [UPDATE_W-1:0] fe_delta_im_s11 = fe_err_im_s11 >>> fe_iq_step_s11;

  reg fe_valid_s12;
  reg fe_ant_s12;
  reg [2:0] fe_tag_s12;
  reg fe_iq_enable_s12;
  reg fe_iq_freeze_s12;
  reg signed [UPDATE_W-1:0] fe_w_re_s12;
  reg signed [UPDATE_W-1:0] fe_w_im_s12;
  reg signed [SNP_SAMPLE_W-1:0] fe_v_i_s12;
  reg signed [SNP_SAMPLE_W-1:0] fe_v_q_s12;
  reg [POWER_SQ_W-1:0] fe_power_s12;
  wire signed [SNP_SAMPLE_W-1:0] fe_v_i_s11 = sat16(fe_rot_i_s11 >>> 15);
  wire signed [SNP_SAMPLE_W-1:0] fe_v_q_s11 = sat16(fe_rot_q_s11 >>> 15);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s12 <= 1'b0;
      fe_ant_s12   <= 1'b0;
      fe_tag_s12   <= TAG_NONE;
    end else begin
      fe_valid_s12 <= fe_valid_s11;
      fe_ant_s12   <= fe_ant_s11;
      fe_tag_s12   <= fe_tag_s11;
    end
  end

  always @(posedge clk) begin
    if (fe_valid_s11) begin
      fe_iq_enable_s12 <= fe_iq_enable_s11;
      fe_iq_freeze_s12 <= fe_iq_freeze_s11;
      fe_w_re_s12      <= fe_w_re_s11 - fe_delta_re_s11;
      fe_w_im_s12      <= fe_w_im_s11 - fe_delta_im_s11;
      fe_v_i_s12       <= fe_v_i_s11;
      fe_v_q_s12       <= fe_v_q_s11;
      fe_power_s12     <= fe_power_s11;
    end
  end

  // Clamp the new coefficient
  wire signed [UPDATE_W-1:0] fe_clamp_re_s12 = fe_w_re_s12 > IQ_HIGH ? IQ_HIGH : (fe_w_re_s12 < IQ_LOW ? IQ_LOW : fe_w_re_s12);
  wire signed [UPDATE_W-1:0] fe_clamp_im_s12 = fe_w_im_s12 > IQ_HIGH ? IQ_HIGH : (fe_w_im_s12 < IQ_LOW ? IQ_LOW : fe_w_im_s12);
  wire fe_update_s12 = fe_valid_s12 && fe_iq_enable_s12 && !fe_iq_freeze_s12;
  wire fe_clear_s12 = fe_valid_s12 && !fe_iq_enable_s12;

  // The product of sample n lands in the coefficient used from sample n + 2 on.
  // When samples are eight cycles apart the next sample's read stage meets this
  // stage, so the new value is forwarded into the coefficient in use.
  wire fe_forward_s4 = fe_valid_s4 && fe_update_s12 && fe_ant_s12 == fe_ant_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_iq_w_re[0] <= {IQ_W{1'b0}};
      fe_iq_w_re[1] <= {IQ_W{1'b0}};
      fe_iq_w_im[0] <= {IQ_W{1'b0}};
      fe_iq_w_im[1] <= {IQ_W{1'b0}};
      fe_iq_n_re[0] <= {IQ_W{1'b0}};
      fe_iq_n_re[1] <= {IQ_W{1'b0}};
      fe_iq_n_im[0] <= {IQ_W{1'b0}};
      fe_iq_n_im[1] <= {IQ_W{1'b0}};
    end else begin
      if (fe_update_s12) begin
        fe_iq_n_re[fe_ant_s12] <= fe_clamp_re_s12[IQ_W-1:0];
        fe_iq_n_im[fe_ant_s12] <= fe_clamp_im_s12[IQ_W-1:0];
      end else if (fe_clear_s12) begin
        fe_iq_n_re[fe_ant_s12] <= {IQ_W{1'b0}};
        fe_iq_n_im[fe_ant_s12] <= {IQ_W{1'b0}};
      end
      if (fe_valid_s4) begin
        if (!fe_iq_enable_s4) begin
          fe_iq_w_re[fe_ant_s4] <= {IQ_W{1'b0}};
          fe_iq_w_im[fe_ant_s4] <= {IQ_W{1'b0}};
        end else if (fe_forward_s4) begin
          fe_iq_w_re[fe_ant_s4] <= fe_clamp_re_s12[IQ_W-1:0];
          fe_iq_w_im[fe_ant_s4] <= fe_clamp_im_s12[IQ_W-1:0];
        end else begin
          fe_iq_w_re[fe_ant_s4] <= fe_iq_n_re[fe_ant_s4];
          fe_iq_w_im[fe_ant_s4] <= fe_iq_n_im[fe_ant_s4];
        end
      end
    end
  end

  // Write the buffer word once both antennas are derotated
  reg [31:0] fe_buf_hold;
  reg [10:0] fe_addr_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_buf_we    <= 1'b0;
      fe_buf_addr  <= {SNP_BUF_ADDR_W{1'b0}};
      fe_buf_wdata <= {SNP_PAIR_W{1'b0}};
      fe_buf_hold  <= 32'd0;
      fe_addr_s9   <= {SNP_BUF_ADDR_W{1'b0}};
    end else begin
      fe_buf_we <= fe_valid_s12 && fe_ant_s12;
      if (fe_valid_s8 && !fe_ant_s8) begin
        fe_addr_s9 <= fe_addr_s2;
      end
      if (fe_valid_s12 && !fe_ant_s12) begin
        fe_buf_hold <= {fe_v_q_s12, fe_v_i_s12};
      end
      if (fe_valid_s12 && fe_ant_s12) begin
        fe_buf_addr  <= fe_addr_s9;
        fe_buf_wdata <= {fe_v_q_s12, fe_v_i_s12, fe_buf_hold};
      end
    end
  end

  // Peak and power for the symbol measurement
  wire [14:0] fe_mag_i_s12 = magnitude(fe_v_i_s12);
  wire [14:0] fe_mag_q_s12 = magnitude(fe_v_q_s12);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_meas_valid_s13 <= 1'b0;
      fe_meas_ant_s13   <= 1'b0;
      fe_meas_tag_s13   <= TAG_NONE;
      fe_meas_peak_s13  <= 15'd0;
      fe_meas_power_s13 <= 16'd0;
    end else begin
      fe_meas_valid_s13 <= fe_valid_s12;
      if (fe_valid_s12) begin
        fe_meas_ant_s13   <= fe_ant_s12;
        fe_meas_tag_s13   <= fe_tag_s12;
        fe_meas_peak_s13  <= fe_mag_i_s12 > fe_mag_q_s12 ? fe_mag_i_s12 : fe_mag_q_s12;
        fe_meas_power_s13 <= fe_power_s12;
      end
    end
  end

  wire fe_scale_busy = (fe_scale_issue != SCALE_IDLE) | (fe_scale_wait != SCALE_IDLE) |
      (fe_scale_done != SCALE_IDLE);
  wire fe_pipe_busy;

  assign fe_pipe_busy = fe_slot_pending | fe_valid_s2 | fe_valid_s3 | fe_valid_s4 | fe_valid_s5 |
      fe_valid_s6 | fe_valid_s7 | fe_valid_s8 | fe_valid_s9 | fe_valid_s10 | fe_valid_s11 |
      fe_valid_s12 | fe_meas_valid_s13;

  assign fe_path_busy = fe_pipe_busy | fe_scale_busy;

endmodule
