// Front-end sample path

module snp_fe_path (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        fe_issue_s1,
    input  wire [47:0] fe_adc_s1,
    input  wire [10:0] fe_addr_s2,
    input  wire [ 3:0] fe_dc_shift_s2,
    input  wire [ 4:0] fe_iq_step_s2,
    input  wire        fe_iq_enable_s2,
    input  wire        fe_iq_freeze_s2,
    input  wire [ 5:0] fe_tag_s2,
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
    output reg  [ 5:0] fe_meas_tag_s13,
    output reg  [14:0] fe_meas_peak_s13,
    output reg  [15:0] fe_meas_power_s13,
    output wire        fe_path_busy
);

  `include "snp_defs.vh"

  localparam integer PRODUCT_W = 2 * SNP_SAMPLE_W;
  localparam integer SUM_W = PRODUCT_W + 2;
  localparam integer POWER_SRC_W = 8;
  localparam integer POWER_SQ_W = 2 * POWER_SRC_W;
  localparam signed [SUM_W-1:0] ROUND_15 = 34'sd16384;
  localparam [14:0] MAGNITUDE_MAX = 15'd32767;

  `include "snp_fe_math.vh"

  // Magnitude limited to 15 bits
  function [14:0] magnitude;
    input signed [15:0] value;
    reg [15:0] absolute;
    begin
      absolute  = value[15] ? -value : value;
      magnitude = absolute[15] ? MAGNITUDE_MAX : absolute[14:0];
    end
  endfunction

  // DC removal
  wire        fe_valid_s3;
  wire        fe_ant_s3;
  wire        fe_valid_s4;
  wire        fe_ant_s4;
  wire [ 5:0] fe_tag_s4;
  wire        fe_iq_enable_s4;
  wire        fe_iq_freeze_s4;
  wire [ 4:0] fe_iq_step_s4;
  wire [15:0] fe_y_i_s4;
  wire [15:0] fe_y_q_s4;
  wire        fe_dc_busy;

  snp_fe_dc u_dc (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .fe_issue_s1    (fe_issue_s1),
      .fe_adc_s1      (fe_adc_s1),
      .fe_dc_shift_s2 (fe_dc_shift_s2),
      .fe_iq_step_s2  (fe_iq_step_s2),
      .fe_iq_enable_s2(fe_iq_enable_s2),
      .fe_iq_freeze_s2(fe_iq_freeze_s2),
      .fe_tag_s2      (fe_tag_s2),
      .fe_land_s2     (fe_land_s2),
      .fe_land_step_s2(fe_land_step_s2),
      .fe_valid_s3    (fe_valid_s3),
      .fe_ant_s3      (fe_ant_s3),
      .fe_valid_s4    (fe_valid_s4),
      .fe_ant_s4      (fe_ant_s4),
      .fe_tag_s4      (fe_tag_s4),
      .fe_iq_enable_s4(fe_iq_enable_s4),
      .fe_iq_freeze_s4(fe_iq_freeze_s4),
      .fe_iq_step_s4  (fe_iq_step_s4),
      .fe_y_i_s4      (fe_y_i_s4),
      .fe_y_q_s4      (fe_y_q_s4),
      .fe_dc_busy     (fe_dc_busy)
  );

  // IQ correction
  wire                           fe_valid_s8;
  wire                           fe_ant_s8;
  wire        [             5:0] fe_tag_s8;
  wire signed [SNP_SAMPLE_W-1:0] fe_z_i_s8;
  wire signed [SNP_SAMPLE_W-1:0] fe_z_q_s8;
  wire                           fe_iq_busy;

  snp_fe_iq u_iq (
      .clk            (clk),
      .rst_n          (rst_n),
      .test_en        (test_en),
      .fe_valid_s3    (fe_valid_s3),
      .fe_ant_s3      (fe_ant_s3),
      .fe_valid_s4    (fe_valid_s4),
      .fe_ant_s4      (fe_ant_s4),
      .fe_tag_s4      (fe_tag_s4),
      .fe_iq_enable_s4(fe_iq_enable_s4),
      .fe_iq_freeze_s4(fe_iq_freeze_s4),
      .fe_iq_step_s4  (fe_iq_step_s4),
      .fe_y_i_s4      (fe_y_i_s4),
      .fe_y_q_s4      (fe_y_q_s4),
      .fe_valid_s8    (fe_valid_s8),
      .fe_ant_s8      (fe_ant_s8),
      .fe_tag_s8      (fe_tag_s8),
      .fe_z_i_s8      (fe_z_i_s8),
      .fe_z_q_s8      (fe_z_q_s8),
      .fe_iq_busy     (fe_iq_busy)
  );

  // Output and stage clocks, each open in the cycles its group loads. Each
  // stage of the derotation and power products has its own clock, so the
  // first stage holds while the idle operands pass.
  reg  fe_valid_s9;
  reg  fe_valid_s10;
  reg  fe_valid_s11;
  reg  fe_valid_s12;
  reg  fe_ant_s12;
  wire fe_pss_hold_load = fe_valid_s8 && !fe_ant_s8;
  wire fe_pss_data_load = fe_valid_s8 && fe_ant_s8;
  wire fe_rot_mul_load = fe_valid_s8;
  wire fe_buf_hold_load = fe_valid_s12 && !fe_ant_s12;
  wire fe_buf_data_load = fe_valid_s12 && fe_ant_s12;
  wire fe_pss_hold_clk;
  wire fe_pss_data_clk;
  wire fe_rot_mul_clk;
  wire fe_rot_sum_clk;
  wire fe_s11_clk;
  wire fe_s12_clk;
  wire fe_buf_hold_clk;
  wire fe_buf_data_clk;
  wire fe_meas_clk;

  snp_clk_gate u_gate_pss_hold (
      .clk    (clk),
      .en     (fe_pss_hold_load),
      .test_en(test_en),
      .gclk   (fe_pss_hold_clk)
  );

  snp_clk_gate u_gate_pss_data (
      .clk    (clk),
      .en     (fe_pss_data_load),
      .test_en(test_en),
      .gclk   (fe_pss_data_clk)
  );

  snp_clk_gate u_gate_rot_mul (
      .clk    (clk),
      .en     (fe_rot_mul_load),
      .test_en(test_en),
      .gclk   (fe_rot_mul_clk)
  );

  snp_clk_gate u_gate_rot_sum (
      .clk    (clk),
      .en     (fe_valid_s9),
      .test_en(test_en),
      .gclk   (fe_rot_sum_clk)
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

  snp_clk_gate u_gate_buf_hold (
      .clk    (clk),
      .en     (fe_buf_hold_load),
      .test_en(test_en),
      .gclk   (fe_buf_hold_clk)
  );

  snp_clk_gate u_gate_buf_data (
      .clk    (clk),
      .en     (fe_buf_data_load),
      .test_en(test_en),
      .gclk   (fe_buf_data_clk)
  );

  snp_clk_gate u_gate_meas (
      .clk    (clk),
      .en     (fe_valid_s12),
      .test_en(test_en),
      .gclk   (fe_meas_clk)
  );

  // Tap to the search path
  reg [31:0] fe_pss_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pss_valid <= 1'b0;
    end else begin
      fe_pss_valid <= fe_valid_s8 && fe_ant_s8;
    end
  end

  always @(posedge fe_pss_hold_clk) begin
    fe_pss_hold <= {fe_z_q_s8, fe_z_i_s8};
  end

  always @(posedge fe_pss_data_clk) begin
    fe_pss_data <= {fe_z_q_s8, fe_z_i_s8, fe_pss_hold};
  end

  // Derotation and power products
  wire signed [POWER_SRC_W-1:0] fe_p_i_s8 = fe_z_i_s8[15:8];
  wire signed [POWER_SRC_W-1:0] fe_p_q_s8 = fe_z_q_s8[15:8];
  wire signed [  PRODUCT_W-1:0] fe_zi_c_s10;
  wire signed [  PRODUCT_W-1:0] fe_zq_s_s10;
  wire signed [  PRODUCT_W-1:0] fe_zq_c_s10;
  wire signed [  PRODUCT_W-1:0] fe_zi_s_s10;
  wire signed [ POWER_SQ_W-1:0] fe_pi_sq_s10;
  wire signed [ POWER_SQ_W-1:0] fe_pq_sq_s10;

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_c (
      .clk_s1(fe_rot_mul_clk),
      .clk_s2(fe_rot_sum_clk),
      .a     (fe_z_i_s8),
      .b     (fe_cos),
      .p     (fe_zi_c_s10)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zq_s (
      .clk_s1(fe_rot_mul_clk),
      .clk_s2(fe_rot_sum_clk),
      .a     (fe_z_q_s8),
      .b     (fe_sin),
      .p     (fe_zq_s_s10)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zq_c (
      .clk_s1(fe_rot_mul_clk),
      .clk_s2(fe_rot_sum_clk),
      .a     (fe_z_q_s8),
      .b     (fe_cos),
      .p     (fe_zq_c_s10)
  );

  snp_fe_mul #(
      .A_WIDTH(SNP_SAMPLE_W),
      .B_WIDTH(SNP_SAMPLE_W)
  ) u_mul_zi_s (
      .clk_s1(fe_rot_mul_clk),
      .clk_s2(fe_rot_sum_clk),
      .a     (fe_z_i_s8),
      .b     (fe_sin),
      .p     (fe_zi_s_s10)
  );

  snp_fe_mul #(
      .A_WIDTH(POWER_SRC_W),
      .B_WIDTH(POWER_SRC_W)
  ) u_mul_power_i (
      .clk_s1(fe_rot_mul_clk),
      .clk_s2(fe_rot_sum_clk),
      .a     (fe_p_i_s8),
      .b     (fe_p_i_s8),
      .p     (fe_pi_sq_s10)
  );

  snp_fe_mul #(
      .A_WIDTH(POWER_SRC_W),
      .B_WIDTH(POWER_SRC_W)
  ) u_mul_power_q (
      .clk_s1(fe_rot_mul_clk),
      .clk_s2(fe_rot_sum_clk),
      .a     (fe_p_q_s8),
      .b     (fe_p_q_s8),
      .p     (fe_pq_sq_s10)
  );


  reg       fe_ant_s9;
  reg [5:0] fe_tag_s9;
  reg       fe_ant_s10;
  reg [5:0] fe_tag_s10;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s9  <= 1'b0;
      fe_valid_s10 <= 1'b0;
    end else begin
      fe_valid_s9  <= fe_valid_s8;
      fe_valid_s10 <= fe_valid_s9;
    end
  end

  always @(posedge fe_rot_mul_clk) begin
    fe_ant_s9 <= fe_ant_s8;
    fe_tag_s9 <= fe_tag_s8;
  end

  always @(posedge fe_rot_sum_clk) begin
    fe_ant_s10 <= fe_ant_s9;
    fe_tag_s10 <= fe_tag_s9;
  end

  // Combine products
  reg                         fe_ant_s11;
  reg        [           5:0] fe_tag_s11;
  reg signed [     SUM_W-1:0] fe_rot_i_s11;
  reg signed [     SUM_W-1:0] fe_rot_q_s11;
  reg        [POWER_SQ_W-1:0] fe_power_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s11 <= 1'b0;
    end else begin
      fe_valid_s11 <= fe_valid_s10;
    end
  end

  wire signed [SUM_W-1:0] fe_rot_i_s10 = widen(fe_zi_c_s10) + widen(fe_zq_s_s10) + ROUND_15;
  wire signed [SUM_W-1:0] fe_rot_q_s10 = widen(fe_zq_c_s10) - widen(fe_zi_s_s10) + ROUND_15;

  always @(posedge fe_s11_clk) begin
    fe_ant_s11   <= fe_ant_s10;
    fe_tag_s11   <= fe_tag_s10;
    fe_rot_i_s11 <= fe_rot_i_s10;
    fe_rot_q_s11 <= fe_rot_q_s10;
    fe_power_s11 <= fe_pi_sq_s10 + fe_pq_sq_s10;
  end

  reg         [             5:0] fe_tag_s12;
  reg signed  [SNP_SAMPLE_W-1:0] fe_v_i_s12;
  reg signed  [SNP_SAMPLE_W-1:0] fe_v_q_s12;
  reg         [  POWER_SQ_W-1:0] fe_power_s12;
  wire signed [SNP_SAMPLE_W-1:0] fe_v_i_s11 = sat16(fe_rot_i_s11 >>> 15);
  wire signed [SNP_SAMPLE_W-1:0] fe_v_q_s11 = sat16(fe_rot_q_s11 >>> 15);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s12 <= 1'b0;
    end else begin
      fe_valid_s12 <= fe_valid_s11;
    end
  end

  always @(posedge fe_s12_clk) begin
    fe_ant_s12   <= fe_ant_s11;
    fe_tag_s12   <= fe_tag_s11;
    fe_v_i_s12   <= fe_v_i_s11;
    fe_v_q_s12   <= fe_v_q_s11;
    fe_power_s12 <= fe_power_s11;
  end

  // Write the buffer word once both antennas are derotated
  reg [31:0] fe_buf_hold;
  reg [10:0] fe_addr_s9;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_buf_we <= 1'b0;
    end else begin
      fe_buf_we <= fe_valid_s12 && fe_ant_s12;
    end
  end

  always @(posedge fe_pss_hold_clk) begin
    fe_addr_s9 <= fe_addr_s2;
  end

  always @(posedge fe_buf_hold_clk) begin
    fe_buf_hold <= {fe_v_q_s12, fe_v_i_s12};
  end

  always @(posedge fe_buf_data_clk) begin
    fe_buf_addr  <= fe_addr_s9;
    fe_buf_wdata <= {fe_v_q_s12, fe_v_i_s12, fe_buf_hold};
  end

  // Peak and power for the symbol measurement
  wire [14:0] fe_mag_i_s12 = magnitude(fe_v_i_s12);
  wire [14:0] fe_mag_q_s12 = magnitude(fe_v_q_s12);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_meas_valid_s13 <= 1'b0;
    end else begin
      fe_meas_valid_s13 <= fe_valid_s12;
    end
  end

  always @(posedge fe_meas_clk) begin
    fe_meas_ant_s13   <= fe_ant_s12;
    fe_meas_tag_s13   <= fe_tag_s12;
    fe_meas_peak_s13  <= fe_mag_i_s12 > fe_mag_q_s12 ? fe_mag_i_s12 : fe_mag_q_s12;
    fe_meas_power_s13 <= fe_power_s12;
  end

  wire fe_pipe_busy;

  assign fe_pipe_busy = fe_dc_busy | fe_iq_busy | fe_valid_s8 | fe_valid_s9 | fe_valid_s10 |
      fe_valid_s11 |
      fe_valid_s12 | fe_meas_valid_s13;

  assign fe_path_busy = fe_pipe_busy;

endmodule
