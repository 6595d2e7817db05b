// Front-end IQ correction

module snp_fe_iq (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               test_en,
    input  wire               fe_valid_s3,
    input  wire               fe_ant_s3,
    input  wire               fe_valid_s4,
    input  wire               fe_ant_s4,
    input  wire        [ 5:0] fe_tag_s4,
    input  wire               fe_iq_enable_s4,
    input  wire               fe_iq_freeze_s4,
    input  wire        [ 4:0] fe_iq_step_s4,
    input  wire signed [15:0] fe_y_i_s4,
    input  wire signed [15:0] fe_y_q_s4,
    output reg                fe_valid_s8,
    output reg                fe_ant_s8,
    output reg         [ 5:0] fe_tag_s8,
    output reg signed  [15:0] fe_z_i_s8,
    output reg signed  [15:0] fe_z_q_s8,
    output wire               fe_iq_busy
);

  `include "snp_defs.vh"

  localparam integer IQ_W = 32;
  localparam integer PRODUCT_W = 2 * SNP_SAMPLE_W;
  localparam integer SUM_W = PRODUCT_W + 2;
  localparam integer UPDATE_W = PRODUCT_W + 2;
  localparam signed [SUM_W-1:0] ROUND_15 = 34'sd16384;
  localparam signed [UPDATE_W-1:0] IQ_HIGH = 34'sd536870912;
  localparam signed [UPDATE_W-1:0] IQ_LOW = -34'sd536870912;

  `include "snp_fe_math.vh"

  // Coefficients per antenna, in use and next
  reg signed [IQ_W-1:0] fe_iq_w_re0;
  reg signed [IQ_W-1:0] fe_iq_w_im0;
  reg signed [IQ_W-1:0] fe_iq_n_re0;
  reg signed [IQ_W-1:0] fe_iq_n_im0;
  reg signed [IQ_W-1:0] fe_iq_w_re1;
  reg signed [IQ_W-1:0] fe_iq_w_im1;
  reg signed [IQ_W-1:0] fe_iq_n_re1;
  reg signed [IQ_W-1:0] fe_iq_n_im1;
  wire signed [IQ_W-1:0] fe_iq_w_re_s3 = fe_ant_s3 ? fe_iq_w_re1 : fe_iq_w_re0;
  wire signed [IQ_W-1:0] fe_iq_w_im_s3 = fe_ant_s3 ? fe_iq_w_im1 : fe_iq_w_im0;

  reg fe_valid_s5;
  reg fe_valid_s6;
  reg fe_valid_s7;
  reg fe_valid_s9;
  reg fe_valid_s10;
  reg fe_valid_s11;
  reg fe_valid_s12;

  // Stage clocks, each open in the cycles its stage loads. Each multiplier
  // stage has its own clock, so the first stage holds while the idle
  // operands pass.
  wire fe_s4_clk;
  wire fe_corr_mul_clk;
  wire fe_corr_sum_clk;
  wire fe_s5_clk;
  wire fe_s6_clk;
  wire fe_s7_clk;
  wire fe_s8_clk;
  wire fe_err_mul_clk;
  wire fe_err_sum_clk;
  wire fe_s11_clk;
  wire fe_s12_clk;

  snp_clk_gate u_gate_s4 (
      .clk    (clk),
      .en     (fe_valid_s3),
      .test_en(test_en),
      .gclk   (fe_s4_clk)
  );

  snp_clk_gate u_gate_corr_mul (
      .clk    (clk),
      .en     (fe_valid_s4),
      .test_en(test_en),
      .gclk   (fe_corr_mul_clk)
  );

  snp_clk_gate u_gate_corr_sum (
      .clk    (clk),
      .en     (fe_valid_s5),
      .test_en(test_en),
      .gclk   (fe_corr_sum_clk)
  );

  snp_clk_gate u_gate_s5 (
      .clk    (clk),
      .en     (fe_valid_s4),
      .test_en(test_en),
      .gclk   (fe_s5_clk)
  );

  snp_clk_gate u_gate_s6 (
      .clk    (clk),
      .en     (fe_valid_s5),
      .test_en(test_en),
      .gclk   (fe_s6_clk)
  );

  snp_clk_gate u_gate_s7 (
      .clk    (clk),
      .en     (fe_valid_s6),
      .test_en(test_en),
      .gclk   (fe_s7_clk)
  );

  snp_clk_gate u_gate_s8 (
      .clk    (clk),
      .en     (fe_valid_s7),
      .test_en(test_en),
      .gclk   (fe_s8_clk)
  );

  snp_clk_gate u_gate_err_mul (
      .clk    (clk),
      .en     (fe_valid_s8),
      .test_en(test_en),
      .gclk   (fe_err_mul_clk)
  );

  snp_clk_gate u_gate_err_sum (
      .clk    (clk),
      .en     (fe_valid_s9),
      .test_en(test_en),
      .gclk   (fe_err_sum_clk)
  );

  snp_clk_gate u_gate_s11 (
      .clk    (clk),
      .en     (fe_valid_s10),
      .test_en(test_en),
      .gclk   (fe_s11_clk)
  );

  snp_clk_gate u_gate_s12 (
      .clk    (clk),
      .en     (fe_valid_s11),
      .test_en(test_en),
      .gclk   (fe_s12_clk)
  );

  // IQ correction products. The coefficient in use is read a stage early,
  // because the antenna's own coefficient is written only in its next sample.
  reg signed [SNP_SAMPLE_W-1:0] fe_w16_re_s4;
  reg signed [SNP_SAMPLE_W-1:0] fe_w16_im_s4;

  always @(posedge fe_s4_clk) begin
    fe_w16_re_s4 <= fe_iq_w_re_s3[30:15];
    fe_w16_im_s4 <= fe_iq_w_im_s3[30:15];
  end

  wire signed [PRODUCT_W-1:0] fe_wr_yi_s6;
  wire signed [PRODUCT_W-1:0] fe_wi_yq_s6;
  wire signed [PRODUCT_W-1:0] fe_wi_yi_s6;
  wire signed [PRODUCT_W-1:0] fe_wr_yq_s6;

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wr_yi (
      .clk_s1(fe_corr_mul_clk),
      .clk_s2(fe_corr_sum_clk),
      .a     (fe_w16_re_s4),
      .b     (fe_y_i_s4),
      .p     (fe_wr_yi_s6)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wi_yq (
      .clk_s1(fe_corr_mul_clk),
      .clk_s2(fe_corr_sum_clk),
      .a     (fe_w16_im_s4),
      .b     (fe_y_q_s4),
      .p     (fe_wi_yq_s6)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wi_yi (
      .clk_s1(fe_corr_mul_clk),
      .clk_s2(fe_corr_sum_clk),
      .a     (fe_w16_im_s4),
      .b     (fe_y_i_s4),
      .p     (fe_wi_yi_s6)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_wr_yq (
      .clk_s1(fe_corr_mul_clk),
      .clk_s2(fe_corr_sum_clk),
      .a     (fe_w16_re_s4),
      .b     (fe_y_q_s4),
      .p     (fe_wr_yq_s6)
  );

  reg                           fe_ant_s5;
  reg        [             5:0] fe_tag_s5;
  reg                           fe_iq_enable_s5;
  reg                           fe_iq_freeze_s5;
  reg        [             4:0] fe_iq_step_s5;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_i_s5;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_q_s5;
  reg                           fe_ant_s6;
  reg        [             5:0] fe_tag_s6;
  reg                           fe_iq_enable_s6;
  reg                           fe_iq_freeze_s6;
  reg        [             4:0] fe_iq_step_s6;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_i_s6;
  reg signed [SNP_SAMPLE_W-1:0] fe_y_q_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s5 <= 1'b0;
      fe_valid_s6 <= 1'b0;
    end else begin
      fe_valid_s5 <= fe_valid_s4;
      fe_valid_s6 <= fe_valid_s5;
    end
  end

  always @(posedge fe_s5_clk) begin
    fe_ant_s5       <= fe_ant_s4;
    fe_tag_s5       <= fe_tag_s4;
    fe_iq_enable_s5 <= fe_iq_enable_s4;
    fe_iq_freeze_s5 <= fe_iq_freeze_s4;
    fe_iq_step_s5   <= fe_iq_step_s4;
    fe_y_i_s5       <= fe_y_i_s4;
    fe_y_q_s5       <= fe_y_q_s4;
  end

  always @(posedge fe_s6_clk) begin
    fe_ant_s6       <= fe_ant_s5;
    fe_tag_s6       <= fe_tag_s5;
    fe_iq_enable_s6 <= fe_iq_enable_s5;
    fe_iq_freeze_s6 <= fe_iq_freeze_s5;
    fe_iq_step_s6   <= fe_iq_step_s5;
    fe_y_i_s6       <= fe_y_i_s5;
    fe_y_q_s6       <= fe_y_q_s5;
  end

  // Sum the correction terms with rounding
  reg                           fe_ant_s7;
  reg        [             5:0] fe_tag_s7;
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
    end else begin
      fe_valid_s7 <= fe_valid_s6;
    end
  end

  wire signed [SUM_W-1:0] fe_corr_i_s6 = widen(fe_wr_yi_s6) + widen(fe_wi_yq_s6) + ROUND_15;
  wire signed [SUM_W-1:0] fe_corr_q_s6 = widen(fe_wi_yi_s6) - widen(fe_wr_yq_s6) + ROUND_15;

  always @(posedge fe_s7_clk) begin
    fe_ant_s7       <= fe_ant_s6;
    fe_tag_s7       <= fe_tag_s6;
    fe_iq_enable_s7 <= fe_iq_enable_s6;
    fe_iq_freeze_s7 <= fe_iq_freeze_s6;
    fe_iq_step_s7   <= fe_iq_step_s6;
    fe_y_i_s7       <= fe_y_i_s6;
    fe_y_q_s7       <= fe_y_q_s6;
    fe_corr_i_s7    <= fe_corr_i_s6;
    fe_corr_q_s7    <= fe_corr_q_s6;
  end

  // Apply the correction
  wire signed [SUM_W-1:0] fe_y_long_i = {{(SUM_W - SNP_SAMPLE_W) {fe_y_i_s7[15]}}, fe_y_i_s7};
  wire signed [SUM_W-1:0] fe_y_long_q = {{(SUM_W - SNP_SAMPLE_W) {fe_y_q_s7[15]}}, fe_y_q_s7};
  wire signed [SUM_W-1:0] fe_z_wide_i = fe_y_long_i + (fe_corr_i_s7 >>> 15);
  wire signed [SUM_W-1:0] fe_z_wide_q = fe_y_long_q + (fe_corr_q_s7 >>> 15);
  wire signed [SNP_SAMPLE_W-1:0] fe_z_sat_i = sat16(fe_z_wide_i);
  wire signed [SNP_SAMPLE_W-1:0] fe_z_sat_q = sat16(fe_z_wide_q);

  reg fe_iq_enable_s8;
  reg fe_iq_freeze_s8;
  reg [4:0] fe_iq_step_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s8 <= 1'b0;
    end else begin
      fe_valid_s8 <= fe_valid_s7;
    end
  end

  always @(posedge fe_s8_clk) begin
    fe_ant_s8       <= fe_ant_s7;
    fe_tag_s8       <= fe_tag_s7;
    fe_iq_enable_s8 <= fe_iq_enable_s7;
    fe_iq_freeze_s8 <= fe_iq_freeze_s7;
    fe_iq_step_s8   <= fe_iq_step_s7;
    fe_z_i_s8       <= fe_iq_enable_s7 ? fe_z_sat_i : fe_y_i_s7;
    fe_z_q_s8       <= fe_iq_enable_s7 ? fe_z_sat_q : fe_y_q_s7;
  end

  // IQ error products
  wire signed [PRODUCT_W-1:0] fe_zi_zi_s10;
  wire signed [PRODUCT_W-1:0] fe_zq_zq_s10;
  wire signed [PRODUCT_W-1:0] fe_zi_zq_s10;

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_zi (
      .clk_s1(fe_err_mul_clk),
      .clk_s2(fe_err_sum_clk),
      .a     (fe_z_i_s8),
      .b     (fe_z_i_s8),
      .p     (fe_zi_zi_s10)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zq_zq (
      .clk_s1(fe_err_mul_clk),
      .clk_s2(fe_err_sum_clk),
      .a     (fe_z_q_s8),
      .b     (fe_z_q_s8),
      .p     (fe_zq_zq_s10)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_zq (
      .clk_s1(fe_err_mul_clk),
      .clk_s2(fe_err_sum_clk),
      .a     (fe_z_i_s8),
      .b     (fe_z_q_s8),
      .p     (fe_zi_zq_s10)
  );


  reg       fe_ant_s9;
  reg       fe_iq_enable_s9;
  reg       fe_iq_freeze_s9;
  reg [4:0] fe_iq_step_s9;
  reg       fe_ant_s10;
  reg       fe_iq_enable_s10;
  reg       fe_iq_freeze_s10;
  reg [4:0] fe_iq_step_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s9  <= 1'b0;
      fe_valid_s10 <= 1'b0;
    end else begin
      fe_valid_s9  <= fe_valid_s8;
      fe_valid_s10 <= fe_valid_s9;
    end
  end

  always @(posedge fe_err_mul_clk) begin
    fe_ant_s9       <= fe_ant_s8;
    fe_iq_enable_s9 <= fe_iq_enable_s8;
    fe_iq_freeze_s9 <= fe_iq_freeze_s8;
    fe_iq_step_s9   <= fe_iq_step_s8;
  end

  always @(posedge fe_err_sum_clk) begin
    fe_ant_s10       <= fe_ant_s9;
    fe_iq_enable_s10 <= fe_iq_enable_s9;
    fe_iq_freeze_s10 <= fe_iq_freeze_s9;
    fe_iq_step_s10   <= fe_iq_step_s9;
  end

  // Form the IQ error
  reg                       fe_ant_s11;
  reg                       fe_iq_enable_s11;
  reg                       fe_iq_freeze_s11;
  reg        [         4:0] fe_iq_step_s11;
  reg signed [UPDATE_W-1:0] fe_err_re_s11;
  reg signed [UPDATE_W-1:0] fe_err_im_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s11 <= 1'b0;
    end else begin
      fe_valid_s11 <= fe_valid_s10;
    end
  end

  wire signed [UPDATE_W-1:0] fe_err_re_s10 = widen(fe_zi_zi_s10) - widen(fe_zq_zq_s10);

  // Step the IQ coefficient, read a stage early for the same reason
  wire signed [IQ_W-1:0] fe_iq_w_re_s10 = fe_ant_s10 ? fe_iq_w_re1 : fe_iq_w_re0;
  wire signed [IQ_W-1:0] fe_iq_w_im_s10 = fe_ant_s10 ? fe_iq_w_im1 : fe_iq_w_im0;
  reg signed [IQ_W-1:0] fe_w_re_now;
  reg signed [IQ_W-1:0] fe_w_im_now;

  always @(posedge fe_s11_clk) begin
    fe_ant_s11       <= fe_ant_s10;
    fe_iq_enable_s11 <= fe_iq_enable_s10;
    fe_iq_freeze_s11 <= fe_iq_freeze_s10;
    fe_iq_step_s11   <= fe_iq_step_s10;
    fe_err_re_s11    <= fe_err_re_s10;
    fe_err_im_s11    <= {fe_zi_zq_s10[PRODUCT_W-1], fe_zi_zq_s10, 1'b0};
    fe_w_re_now      <= fe_iq_w_re_s10;
    fe_w_im_now      <= fe_iq_w_im_s10;
  end

  wire signed [UPDATE_W-1:0] fe_w_re_s11 = {{(UPDATE_W - IQ_W) {fe_w_re_now[IQ_W-1]}}, fe_w_re_now};
  wire signed [UPDATE_W-1:0] fe_w_im_s11 = {{(UPDATE_W - IQ_W) {fe_w_im_now[IQ_W-1]}}, fe_w_im_now};
  wire signed [UPDATE_W-1:0] fe_delta_re_s11 = fe_err_re_s11 >>> fe_iq_step_s11;
  wire signed [UPDATE_W-1:0] fe_delta_im_s11 = fe_err_im_s11 >>> fe_iq_step_s11;

  reg fe_ant_s12;
  reg fe_iq_enable_s12;
  reg fe_iq_freeze_s12;
  reg signed [UPDATE_W-1:0] fe_w_re_s12;
  reg signed [UPDATE_W-1:0] fe_w_im_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s12 <= 1'b0;
    end else begin
      fe_valid_s12 <= fe_valid_s11;
    end
  end

  always @(posedge fe_s12_clk) begin
    fe_ant_s12       <= fe_ant_s11;
    fe_iq_enable_s12 <= fe_iq_enable_s11;
    fe_iq_freeze_s12 <= fe_iq_freeze_s11;
    fe_w_re_s12      <= fe_w_re_s11 - fe_delta_re_s11;
    fe_w_im_s12      <= fe_w_im_s11 - fe_delta_im_s11;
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

  // Copy the reset for the coefficients. The gates open on the registered
  // flag rather than on rst_n, and the copy holds the coefficients in reset
  // through the one cycle in which the flag keeps the gates open after rst_n
  // rises.
  (* keep = 1 *) reg fe_iq_open;
  (* keep = 1 *) reg fe_iq_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_iq_open  <= 1'b1;
      fe_iq_rst_n <= 1'b0;
    end else begin
      fe_iq_open  <= 1'b0;
      fe_iq_rst_n <= 1'b1;
    end
  end

  // Write each antenna's coefficients through their own gates
  wire fe_w0_load = fe_valid_s4 && !fe_ant_s4 || fe_iq_open;
  wire fe_w1_load = fe_valid_s4 && fe_ant_s4 || fe_iq_open;
  wire fe_n0_load = (fe_update_s12 || fe_clear_s12) && !fe_ant_s12 || fe_iq_open;
  wire fe_n1_load = (fe_update_s12 || fe_clear_s12) && fe_ant_s12 || fe_iq_open;
  wire fe_w0_clk;
  wire fe_w1_clk;
  wire fe_n0_clk;
  wire fe_n1_clk;

  snp_clk_gate u_gate_w0 (
      .clk    (clk),
      .en     (fe_w0_load),
      .test_en(test_en),
      .gclk   (fe_w0_clk)
  );

  snp_clk_gate u_gate_n0 (
      .clk    (clk),
      .en     (fe_n0_load),
      .test_en(test_en),
      .gclk   (fe_n0_clk)
  );

  snp_clk_gate u_gate_w1 (
      .clk    (clk),
      .en     (fe_w1_load),
      .test_en(test_en),
      .gclk   (fe_w1_clk)
  );

  snp_clk_gate u_gate_n1 (
      .clk    (clk),
      .en     (fe_n1_load),
      .test_en(test_en),
      .gclk   (fe_n1_clk)
  );

  always @(posedge fe_w0_clk or negedge fe_iq_rst_n) begin
    if (!fe_iq_rst_n) begin
      fe_iq_w_re0 <= {IQ_W{1'b0}};
      fe_iq_w_im0 <= {IQ_W{1'b0}};
    end else if (!fe_iq_enable_s4) begin
      fe_iq_w_re0 <= {IQ_W{1'b0}};
      fe_iq_w_im0 <= {IQ_W{1'b0}};
    end else if (fe_forward_s4) begin
      fe_iq_w_re0 <= fe_clamp_re_s12[IQ_W-1:0];
      fe_iq_w_im0 <= fe_clamp_im_s12[IQ_W-1:0];
    end else begin
      fe_iq_w_re0 <= fe_iq_n_re0;
      fe_iq_w_im0 <= fe_iq_n_im0;
    end
  end

  always @(posedge fe_n0_clk or negedge fe_iq_rst_n) begin
    if (!fe_iq_rst_n) begin
      fe_iq_n_re0 <= {IQ_W{1'b0}};
      fe_iq_n_im0 <= {IQ_W{1'b0}};
    end else if (fe_iq_enable_s12) begin
      fe_iq_n_re0 <= fe_clamp_re_s12[IQ_W-1:0];
      fe_iq_n_im0 <= fe_clamp_im_s12[IQ_W-1:0];
    end else begin
      fe_iq_n_re0 <= {IQ_W{1'b0}};
      fe_iq_n_im0 <= {IQ_W{1'b0}};
    end
  end

  always @(posedge fe_w1_clk or negedge fe_iq_rst_n) begin
    if (!fe_iq_rst_n) begin
      fe_iq_w_re1 <= {IQ_W{1'b0}};
      fe_iq_w_im1 <= {IQ_W{1'b0}};
    end else if (!fe_iq_enable_s4) begin
      fe_iq_w_re1 <= {IQ_W{1'b0}};
      fe_iq_w_im1 <= {IQ_W{1'b0}};
    end else if (fe_forward_s4) begin
      fe_iq_w_re1 <= fe_clamp_re_s12[IQ_W-1:0];
      fe_iq_w_im1 <= fe_clamp_im_s12[IQ_W-1:0];
    end else begin
      fe_iq_w_re1 <= fe_iq_n_re1;
      fe_iq_w_im1 <= fe_iq_n_im1;
    end
  end

  always @(posedge fe_n1_clk or negedge fe_iq_rst_n) begin
    if (!fe_iq_rst_n) begin
      fe_iq_n_re1 <= {IQ_W{1'b0}};
      fe_iq_n_im1 <= {IQ_W{1'b0}};
    end else if (fe_iq_enable_s12) begin
      fe_iq_n_re1 <= fe_clamp_re_s12[IQ_W-1:0];
      fe_iq_n_im1 <= fe_clamp_im_s12[IQ_W-1:0];
    end else begin
      fe_iq_n_re1 <= {IQ_W{1'b0}};
      fe_iq_n_im1 <= {IQ_W{1'b0}};
    end
  end

  assign fe_iq_busy = fe_valid_s4 | fe_valid_s5 | fe_valid_s6 | fe_valid_s7 | fe_valid_s8 |
      fe_valid_s9 | fe_valid_s10 | fe_valid_s11 | fe_valid_s12;

endmodule
