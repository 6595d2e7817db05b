// SSS phase, magnitude and record fields

module snp_sss_meas (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               test_en,
    input  wire               seq_srst,
    input  wire               sss_meas_start,
    input  wire signed [22:0] sss_corr_c_re,
    input  wire signed [22:0] sss_corr_c_im,
    input  wire signed [22:0] sss_meas_pair_re,
    input  wire signed [22:0] sss_meas_pair_im,
    input  wire        [41:0] sss_energy,
    input  wire signed [ 5:0] sss_exp_ref,
    input  wire        [ 4:0] sss_norm_shift,
    input  wire               sss_meas_search,
    input  wire signed [15:0] sss_meas_cfo_in,
    input  wire        [ 1:0] sss_corr_shift1,
    output reg                sss_meas_done,
    output reg signed  [15:0] sss_meas_cfo,
    output reg signed  [15:0] sss_meas_rsrp,
    output reg signed  [15:0] sss_meas_sinr,
    output wire signed [15:0] sss_meas_fine,
    output wire signed [17:0] sss_meas_total
);

  `include "snp_sss_tables.vh"

  localparam integer XY_W = 30;
  localparam integer ACC_W = 27;
  localparam integer S_W = 56;
  localparam [3:0] STEP_LAST = 4'd13;
  localparam signed [11:0] CFO_SCALE = 12'sd1914;
  localparam signed [16:0] GAIN_SCALE = 17'sd11526;
  localparam signed [8:0] MEAN_SCALE = 9'sd129;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ROTATE = 3'd1;
  localparam [2:0] ST_PRODUCT = 3'd2;
  localparam [2:0] ST_FIELDS = 3'd3;
  localparam [2:0] ST_LOG = 3'd4;

  // Logarithm in 1/16 steps, 16 m + the four bits below the leading one
  function [9:0] log16;
    input [S_W-1:0] value;
    integer bit_index;
    reg [5:0] lead;
    reg [3:0] fraction;
    begin
      lead = 6'd0;
      fraction = 4'd0;
      for (bit_index = 0; bit_index < S_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          lead = bit_index[5:0];
          fraction = {
            value[(bit_index+S_W-1)%S_W] && bit_index >= 1,
            value[(bit_index+S_W-2)%S_W] && bit_index >= 2,
            value[(bit_index+S_W-3)%S_W] && bit_index >= 3,
            value[(bit_index+S_W-4)%S_W] && bit_index >= 4
          };
        end
      end
      log16 = {lead, fraction};
    end
  endfunction

  reg [2:0] sss_meas_state;
  reg [3:0] sss_step;
  reg signed [XY_W-1:0] sss_x;
  reg signed [XY_W-1:0] sss_y;
  reg [15:0] sss_z;
  reg [2:0] sss_wait;
  reg sss_acc_pass;

  // Shifted values and the angle of a step, registered before the add
  reg signed [XY_W-1:0] sss_x_shift;
  reg signed [XY_W-1:0] sss_y_shift;
  reg [15:0] sss_angle;
  reg sss_shifted;
  reg [15:0] sss_phase;
  wire [15:0] sss_angle_next = sss_y[XY_W-1] ? sss_z - sss_angle : sss_z + sss_angle;
  wire signed [ACC_W-1:0] sss_c_re_wide = {{(ACC_W - 23) {sss_corr_c_re[22]}}, sss_corr_c_re};
  wire signed [ACC_W-1:0] sss_c_im_wide = {{(ACC_W - 23) {sss_corr_c_im[22]}}, sss_corr_c_im};

  // Phase pair: the summed pair of a search, this burst's pair of an SSB job
  wire signed [ACC_W-1:0] sss_sum_re = {{(ACC_W - 23) {sss_meas_pair_re[22]}}, sss_meas_pair_re};
  wire signed [ACC_W-1:0] sss_sum_im = {{(ACC_W - 23) {sss_meas_pair_im[22]}}, sss_meas_pair_im};

  // CORDIC start from a pair, rotated by a half turn when its real part is negative
  function [XY_W-1:0] start_x;
    input [ACC_W-1:0] re;
    begin
      start_x = re[ACC_W-1] ? {XY_W{1'b0}} - {{(XY_W - ACC_W) {re[ACC_W-1]}}, re} :
          {{(XY_W - ACC_W) {re[ACC_W-1]}}, re};
    end
  endfunction

  function [XY_W-1:0] start_y;
    input [ACC_W-1:0] re;
    input [ACC_W-1:0] im;
    begin
      start_y = re[ACC_W-1] ? {XY_W{1'b0}} - {{(XY_W - ACC_W) {im[ACC_W-1]}}, im} :
          {{(XY_W - ACC_W) {im[ACC_W-1]}}, im};
    end
  endfunction

  // Record products, clocked only while the state machine waits for them
  wire signed [27:0] sss_cfo_product;
  wire signed [XY_W+16:0] sss_gain_product;
  wire signed [51:0] sss_mean_product;
  wire sss_product_load = sss_meas_state == ST_PRODUCT;
  wire sss_product_clk;

  snp_clk_gate u_gate_product (
      .clk    (clk),
      .en     (sss_product_load),
      .test_en(test_en),
      .gclk   (sss_product_clk)
  );

  snp_mul #(
      .A_WIDTH(16),
      .B_WIDTH(12)
  ) u_mul_cfo (
      .clk(sss_product_clk),
      .a  (sss_phase),
      .b  (CFO_SCALE),
      .p  (sss_cfo_product)
  );

  snp_mul #(
      .A_WIDTH(XY_W),
      .B_WIDTH(17)
  ) u_mul_gain (
      .clk(sss_product_clk),
      .a  (sss_x),
      .b  (GAIN_SCALE),
      .p  (sss_gain_product)
  );

  snp_mul #(
      .A_WIDTH(43),
      .B_WIDTH(9)
  ) u_mul_mean (
      .clk(sss_product_clk),
      .a  ({1'b0, sss_energy}),
      .b  (MEAN_SCALE),
      .p  (sss_mean_product)
  );

  // Rounded products
  wire signed [27:0] sss_fine_wide = (sss_cfo_product + 28'sd32768) >>> 16;
  wire signed [XY_W+16:0] sss_gain_wide = (sss_gain_product + 47'sd32768) >>> 16;
  wire signed [51:0] sss_mean_wide = (sss_mean_product + 52'sd32768) >>> 16;

  reg signed [15:0] sss_fine;
  reg [26:0] sss_gain;
  reg [35:0] sss_mean;

  // Record fields
  wire [S_W-1:0] sss_signal = {{(S_W - 27) {1'b0}}, sss_gain} << sss_norm_shift;
  wire [S_W-1:0] sss_energy_wide = {{(S_W - 42) {1'b0}}, sss_energy};
  wire [S_W-1:0] sss_noise = sss_energy_wide > sss_signal ? sss_energy_wide - sss_signal :
      {S_W{1'b0}};
  wire [9:0] sss_log_gain = log16({{(S_W - 27) {1'b0}}, sss_gain});
  wire [10:0] sss_log_signal = sss_gain == 27'd0 ? 11'd0 :
      {1'b0, sss_log_gain} + {2'd0, sss_norm_shift, 4'd0};
  wire [9:0] sss_log_noise = log16(sss_noise);
  wire [9:0] sss_log_mean = log16({{(S_W - 36) {1'b0}}, sss_mean});
  wire signed [12:0] sss_rsrp_wide = $signed(
      {3'd0, sss_log_mean}
  ) + $signed(
      {{2{sss_exp_ref[5]}}, sss_exp_ref, 5'd0}
  );
  wire signed [12:0] sss_sinr_wide = $signed(
      {2'd0, sss_log_signal}
  ) - $signed(
      {3'd0, sss_log_noise}
  );
  wire signed [17:0] sss_cfo_wide = sss_meas_search ? $signed(
      {{2{sss_meas_cfo_in[15]}}, sss_meas_cfo_in}
  ) + $signed(
      {4'd0, sss_corr_shift1, 12'd0}
  ) - 18'sd4096 + $signed(
      {{2{sss_fine[15]}}, sss_fine}
  ) : $signed(
      {{2{sss_fine[15]}}, sss_fine}
  );

  assign sss_meas_fine  = sss_fine;
  assign sss_meas_total = sss_cfo_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sss_meas_state <= ST_IDLE;
      sss_step       <= 4'd0;
      sss_x          <= {XY_W{1'b0}};
      sss_y          <= {XY_W{1'b0}};
      sss_z          <= 16'd0;
      sss_wait       <= 3'd0;
      sss_x_shift    <= {XY_W{1'b0}};
      sss_y_shift    <= {XY_W{1'b0}};
      sss_angle      <= 16'd0;
      sss_shifted    <= 1'b0;
      sss_phase      <= 16'd0;
      sss_acc_pass   <= 1'b0;
      sss_fine       <= 16'sd0;
      sss_gain       <= 27'd0;
      sss_mean       <= 36'd0;
      sss_meas_done  <= 1'b0;
      sss_meas_cfo   <= 16'sd0;
      sss_meas_rsrp  <= 16'sd0;
      sss_meas_sinr  <= 16'sd0;
    end else if (seq_srst) begin
      sss_meas_state <= ST_IDLE;
      sss_meas_done  <= 1'b0;
    end else begin
      sss_meas_done <= 1'b0;
      case (sss_meas_state)
        ST_IDLE: begin
          if (sss_meas_start) begin
            sss_step       <= 4'd0;
            sss_shifted    <= 1'b0;
            sss_acc_pass   <= 1'b1;
            sss_x          <= start_x(sss_sum_re);
            sss_y          <= start_y(sss_sum_re, sss_sum_im);
            sss_z          <= sss_sum_re[ACC_W-1] ? 16'h8000 : 16'h0000;
            sss_meas_state <= ST_ROTATE;
          end
        end

        // One CORDIC step per two cycles
        ST_ROTATE: begin
          sss_shifted <= !sss_shifted;
          if (!sss_shifted) begin
            sss_x_shift <= sss_x >>> sss_step;
            sss_y_shift <= sss_y >>> sss_step;
            sss_angle   <= sss_atan(sss_step);
          end else begin
            if (!sss_y[XY_W-1]) begin
              sss_x <= sss_x + sss_y_shift;
              sss_y <= sss_y - sss_x_shift;
            end else begin
              sss_x <= sss_x - sss_y_shift;
              sss_y <= sss_y + sss_x_shift;
            end
            sss_z <= sss_angle_next;
            sss_step <= sss_step + 4'd1;
            if (sss_step == STEP_LAST && sss_acc_pass) begin
              sss_phase    <= sss_angle_next;
              sss_acc_pass <= 1'b0;
              sss_step     <= 4'd0;
              sss_x        <= start_x(sss_c_re_wide);
              sss_y        <= start_y(sss_c_re_wide, sss_c_im_wide);
              sss_z        <= 16'h0000;
            end else if (sss_step == STEP_LAST) begin
              sss_wait       <= 3'd0;
              sss_meas_state <= ST_PRODUCT;
            end
          end
        end

        // Wait out the multiplier pipeline
        ST_PRODUCT: begin
          sss_wait <= sss_wait + 3'd1;
          if (sss_wait == 3'd2) begin
            sss_fine       <= sss_fine_wide[15:0];
            sss_gain       <= sss_gain_wide[26:0];
            sss_mean       <= sss_mean_wide[35:0];
            sss_meas_state <= ST_FIELDS;
          end
        end

        ST_FIELDS: begin
          sss_meas_cfo <= sss_cfo_wide > 18'sd32767 ? 16'sh7fff :
              sss_cfo_wide < -18'sd32768 ? 16'sh8000 : sss_cfo_wide[15:0];
          sss_meas_rsrp <= {{3{sss_rsrp_wide[12]}}, sss_rsrp_wide};
          sss_meas_sinr <= {{3{sss_sinr_wide[12]}}, sss_sinr_wide};
          sss_meas_state <= ST_LOG;
        end

        ST_LOG: begin
          sss_meas_done  <= 1'b1;
          sss_meas_state <= ST_IDLE;
        end

        default: sss_meas_state <= ST_IDLE;
      endcase
    end
  end

endmodule
