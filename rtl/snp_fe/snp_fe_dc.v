// Front-end DC removal

module snp_fe_dc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        fe_issue_s1,
    input  wire [47:0] fe_adc_s1,
    input  wire [ 3:0] fe_dc_shift_s2,
    input  wire [ 4:0] fe_iq_step_s2,
    input  wire        fe_iq_enable_s2,
    input  wire        fe_iq_freeze_s2,
    input  wire [ 5:0] fe_tag_s2,
    input  wire        fe_land_s2,
    input  wire [ 5:0] fe_land_step_s2,
    output reg         fe_valid_s3,
    output reg         fe_ant_s3,
    output reg         fe_valid_s4,
    output reg         fe_ant_s4,
    output reg  [ 5:0] fe_tag_s4,
    output reg         fe_iq_enable_s4,
    output reg         fe_iq_freeze_s4,
    output reg  [ 4:0] fe_iq_step_s4,
    output reg  [15:0] fe_y_i_s4,
    output reg  [15:0] fe_y_q_s4,
    output wire        fe_dc_busy
);

  `include "snp_defs.vh"

  localparam integer ACC_W = 32;
  localparam integer PRODUCT_W = 2 * SNP_SAMPLE_W;
  localparam integer SUM_W = PRODUCT_W + 2;
  localparam integer DIFF_W = ACC_W + 1;
  localparam integer ROUND_W = ACC_W - 11;
  localparam signed [ACC_W:0] ROUND_12 = 33'sd2048;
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

  `include "snp_fe_math.vh"

  // Antenna slots, antenna 0 then antenna 1
  reg fe_slot_pending;
  reg fe_valid_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_slot_pending <= 1'b0;
      fe_valid_s2     <= 1'b0;
    end else begin
      fe_slot_pending <= fe_issue_s1;
      fe_valid_s2     <= fe_issue_s1 | fe_slot_pending;
    end
  end

  // Stage clocks, each open in the cycles its stage loads
  wire fe_s2_load = fe_issue_s1 | fe_slot_pending;
  wire fe_s2_clk;
  wire fe_s3_clk;
  wire fe_s4_clk;

  snp_clk_gate u_gate_s2 (
      .clk    (clk),
      .en     (fe_s2_load),
      .test_en(test_en),
      .gclk   (fe_s2_clk)
  );

  snp_clk_gate u_gate_s3 (
      .clk    (clk),
      .en     (fe_valid_s2),
      .test_en(test_en),
      .gclk   (fe_s3_clk)
  );

  snp_clk_gate u_gate_s4 (
      .clk    (clk),
      .en     (fe_valid_s3),
      .test_en(test_en),
      .gclk   (fe_s4_clk)
  );

  // DC estimates per antenna
  reg signed [ACC_W-1:0] fe_dc_acc_i0;
  reg signed [ACC_W-1:0] fe_dc_acc_q0;
  reg signed [ACC_W-1:0] fe_dc_acc_i1;
  reg signed [ACC_W-1:0] fe_dc_acc_q1;

  // Select the antenna's sample and DC estimate a cycle ahead. Antenna 1
  // follows antenna 0 by one cycle, and an estimate is written back two cycles
  // after its read, long before the antenna's next sample, so the early read
  // sees the same value. The antenna select then drives registers only.
  reg fe_ant_s2;
  reg signed [SNP_SAMPLE_W-1:0] fe_x_i_s2;
  reg signed [SNP_SAMPLE_W-1:0] fe_x_q_s2;
  reg signed [ACC_W-1:0] fe_acc_i_s2;
  reg signed [ACC_W-1:0] fe_acc_q_s2;
  wire [11:0] fe_adc_i_s1 = fe_slot_pending ? fe_adc_s1[35:24] : fe_adc_s1[11:0];
  wire [11:0] fe_adc_q_s1 = fe_slot_pending ? fe_adc_s1[47:36] : fe_adc_s1[23:12];

  always @(posedge fe_s2_clk) begin
    fe_ant_s2   <= fe_slot_pending;
    fe_x_i_s2   <= {fe_adc_i_s1, 4'd0};
    fe_x_q_s2   <= {fe_adc_q_s1, 4'd0};
    fe_acc_i_s2 <= (fe_slot_pending ? fe_dc_acc_i1 : fe_dc_acc_i0);
    fe_acc_q_s2 <= (fe_slot_pending ? fe_dc_acc_q1 : fe_dc_acc_q0);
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

  reg [5:0] fe_tag_s3;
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
    end else begin
      fe_valid_s3 <= fe_valid_s2;
    end
  end

  always @(posedge fe_s3_clk) begin
    fe_ant_s3       <= fe_ant_s2;
    fe_tag_s3       <= fe_tag_s2;
    fe_shift_s3     <= fe_dc_shift_s2;
    fe_iq_enable_s3 <= fe_iq_enable_s2;
    fe_iq_freeze_s3 <= fe_iq_freeze_s2;
    fe_iq_step_s3   <= fe_iq_step_s2;
    fe_x_i_s3       <= fe_x_i_s2;
    fe_x_q_s3       <= fe_x_q_s2;
    fe_dc_i_s3      <= fe_acc_round_i[ACC_W:12];
    fe_dc_q_s3      <= fe_acc_round_q[ACC_W:12];
    fe_err_i_s3     <= fe_x_wide_i - fe_acc_long_i;
    fe_err_q_s3     <= fe_x_wide_q - fe_acc_long_q;
    fe_acc_i_s3     <= fe_acc_i_s2;
    fe_acc_q_s3     <= fe_acc_q_s2;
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

  always @(posedge fe_s3_clk) begin
    if (fe_valid_s2 && fe_ant_s2 && fe_land_s2) begin
      fe_scale_step <= fe_land_step_s2;
    end
  end

  // Factor round(2^14 2^(r/4)) for the step 4q + r, and shift 14 - q
  reg signed [ACC_W-1:0] fe_scale_operand;
  reg signed [FACTOR_W-1:0] fe_scale_factor;

  always @(*) begin
    case (fe_scale_issue)
      SCALE_A0_Q: fe_scale_operand = fe_dc_acc_q0;
      SCALE_A1_I: fe_scale_operand = fe_dc_acc_i1;
      SCALE_A1_Q: fe_scale_operand = fe_dc_acc_q1;
      default: fe_scale_operand = fe_dc_acc_i0;
    endcase
    case (fe_scale_step[1:0])
      2'd1: fe_scale_factor = 16'sd19484;
      2'd2: fe_scale_factor = 16'sd23170;
      2'd3: fe_scale_factor = 16'sd27554;
      default: fe_scale_factor = 16'sd16384;
    endcase
  end

  wire signed [SCALED_W-1:0] fe_scale_product;

  wire fe_scale_mul_load = fe_scale_issue != SCALE_IDLE;
  wire fe_scale_sum_load = fe_scale_wait != SCALE_IDLE;
  wire fe_scale_mul_clk;
  wire fe_scale_sum_clk;

  snp_clk_gate u_gate_scale_mul (
      .clk    (clk),
      .en     (fe_scale_mul_load),
      .test_en(test_en),
      .gclk   (fe_scale_mul_clk)
  );

  snp_clk_gate u_gate_scale_sum (
      .clk    (clk),
      .en     (fe_scale_sum_load),
      .test_en(test_en),
      .gclk   (fe_scale_sum_clk)
  );

  snp_fe_mul #(
      .A_WIDTH(ACC_W),
      .B_WIDTH(FACTOR_W)
  ) u_mul_dc_scale (
      .clk_s1(fe_scale_mul_clk),
      .clk_s2(fe_scale_sum_clk),
      .a(fe_scale_operand),
      .b(fe_scale_factor),
      .p(fe_scale_product)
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

  // Write each estimate through its own gate, from the update or the scaling
  wire signed [ACC_W-1:0] fe_acc_write_i = fe_valid_s3 ? (dc_bypass_s3 ? {ACC_W{1'b0}} : fe_acc_next_i) : fe_scaled;
  wire signed [ACC_W-1:0] fe_acc_write_q = fe_valid_s3 ? (dc_bypass_s3 ? {ACC_W{1'b0}} : fe_acc_next_q) : fe_scaled;
  // Copy the reset for the estimates. The gates open on the registered flag
  // rather than on rst_n, and the copy holds the estimates in reset through
  // the one cycle in which the flag keeps the gates open after rst_n rises.
  (* keep = 1 *) reg fe_dc_open;
  (* keep = 1 *) reg fe_dc_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_open  <= 1'b1;
      fe_dc_rst_n <= 1'b0;
    end else begin
      fe_dc_open  <= 1'b0;
      fe_dc_rst_n <= 1'b1;
    end
  end

  wire fe_acc_i0_load = fe_valid_s3 && !fe_ant_s3 || fe_scale_done == SCALE_A0_I || fe_dc_open;
  wire fe_acc_q0_load = fe_valid_s3 && !fe_ant_s3 || fe_scale_done == SCALE_A0_Q || fe_dc_open;
  wire fe_acc_i1_load = fe_valid_s3 && fe_ant_s3 || fe_scale_done == SCALE_A1_I || fe_dc_open;
  wire fe_acc_q1_load = fe_valid_s3 && fe_ant_s3 || fe_scale_done == SCALE_A1_Q || fe_dc_open;
  wire fe_acc_i0_clk;
  wire fe_acc_q0_clk;
  wire fe_acc_i1_clk;
  wire fe_acc_q1_clk;

  snp_clk_gate u_gate_acc_i0 (
      .clk    (clk),
      .en     (fe_acc_i0_load),
      .test_en(test_en),
      .gclk   (fe_acc_i0_clk)
  );

  snp_clk_gate u_gate_acc_q0 (
      .clk    (clk),
      .en     (fe_acc_q0_load),
      .test_en(test_en),
      .gclk   (fe_acc_q0_clk)
  );

  snp_clk_gate u_gate_acc_i1 (
      .clk    (clk),
      .en     (fe_acc_i1_load),
      .test_en(test_en),
      .gclk   (fe_acc_i1_clk)
  );

  snp_clk_gate u_gate_acc_q1 (
      .clk    (clk),
      .en     (fe_acc_q1_load),
      .test_en(test_en),
      .gclk   (fe_acc_q1_clk)
  );

  always @(posedge fe_acc_i0_clk or negedge fe_dc_rst_n) begin
    if (!fe_dc_rst_n) begin
      fe_dc_acc_i0 <= {ACC_W{1'b0}};
    end else begin
      fe_dc_acc_i0 <= fe_acc_write_i;
    end
  end

  always @(posedge fe_acc_q0_clk or negedge fe_dc_rst_n) begin
    if (!fe_dc_rst_n) begin
      fe_dc_acc_q0 <= {ACC_W{1'b0}};
    end else begin
      fe_dc_acc_q0 <= fe_acc_write_q;
    end
  end

  always @(posedge fe_acc_i1_clk or negedge fe_dc_rst_n) begin
    if (!fe_dc_rst_n) begin
      fe_dc_acc_i1 <= {ACC_W{1'b0}};
    end else begin
      fe_dc_acc_i1 <= fe_acc_write_i;
    end
  end

  always @(posedge fe_acc_q1_clk or negedge fe_dc_rst_n) begin
    if (!fe_dc_rst_n) begin
      fe_dc_acc_q1 <= {ACC_W{1'b0}};
    end else begin
      fe_dc_acc_q1 <= fe_acc_write_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s4 <= 1'b0;
    end else begin
      fe_valid_s4 <= fe_valid_s3;
    end
  end

  always @(posedge fe_s4_clk) begin
    fe_ant_s4       <= fe_ant_s3;
    fe_tag_s4       <= fe_tag_s3;
    fe_iq_enable_s4 <= fe_iq_enable_s3;
    fe_iq_freeze_s4 <= fe_iq_freeze_s3;
    fe_iq_step_s4   <= fe_iq_step_s3;
    fe_y_i_s4       <= dc_bypass_s3 ? fe_x_i_s3 : fe_y_sat_i;
    fe_y_q_s4       <= dc_bypass_s3 ? fe_x_q_s3 : fe_y_sat_q;
  end

  wire fe_scale_busy = (fe_scale_issue != SCALE_IDLE) | (fe_scale_wait != SCALE_IDLE) |
      (fe_scale_done != SCALE_IDLE);

  assign fe_dc_busy = fe_slot_pending | fe_valid_s2 | fe_valid_s3 | fe_scale_busy;

endmodule
