// Tracking slot close and loop updates

module snp_trk_close (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         srst,
    input  wire         boundary,
    input  wire         clear,
    input  wire         start,
    input  wire [ 13:0] slot,
    input  wire         slot_restart,
    input  wire         cfg_freq,
    input  wire         cfg_sco,
    input  wire         cfg_timing,
    input  wire         cfg_ds_class,
    input  wire         cfg_record,
    input  wire [ 23:0] cfg_gains,
    input  wire         cp_present,
    input  wire [ 43:0] cp_re,
    input  wire [ 43:0] cp_im,
    input  wire         slope_present,
    input  wire [ 35:0] slope_re,
    input  wire [ 35:0] slope_im,
    input  wire [  3:0] slope_delta,
    input  wire [ 21:0] slope_ramp,
    input  wire [ 21:0] slope_ramp_last,
    input  wire         phase_present,
    input  wire [ 31:0] phase_re,
    input  wire [ 31:0] phase_im,
    input  wire [  3:0] phase_sym,
    input  wire [  3:0] phase_dist,
    input  wire         prof_present,
    input  wire [  7:0] prof_first,
    input  wire [  8:0] prof_spread,
    input  wire [  1:0] prof_class,
    input  wire [ 15:0] d_slot,
    input  wire [ 15:0] d_next,
    output wire         busy,
    output reg          trk_meas_valid,
    output reg  [ 13:0] trk_meas_slot,
    output reg          trk_meas_freq,
    output reg          trk_meas_sco,
    output reg          trk_meas_timing,
    output wire [ 31:0] trk_freq,
    output wire [ 31:0] trk_sco,
    output reg  [  7:0] trk_timing_step,
    output reg  [  1:0] trk_ds_class,
    output reg          trk_rec_valid,
    output reg  [127:0] trk_rec_data
);

  `include "snp_defs.vh"
  `include "snp_trk_defs.vh"

  localparam integer LOOP_W = SNP_TRK_LOOP_W;
  localparam integer WIDE_W = LOOP_W + 2;
  localparam integer ANGLE_W = SNP_TRK_ANGLE_W;
  localparam integer TAU_W = SNP_TRK_TAU_W;
  localparam integer MUL_A_W = 24;
  localparam integer MUL_B_W = 21;
  localparam integer MUL_P_W = MUL_A_W + MUL_B_W;
  localparam integer IN_W = SNP_TRK_CP_SUM_W;
  localparam integer SLOT_W = SNP_SLOT_COUNT_W;
  localparam integer DT_W = 24;
  localparam integer TIME_W = 18;
  localparam integer AGE_W = 3;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_CP = 5'd1;
  localparam [4:0] ST_CP_WAIT = 5'd2;
  localparam [4:0] ST_PHASE = 5'd3;
  localparam [4:0] ST_PHASE_WAIT = 5'd4;
  localparam [4:0] ST_PRED = 5'd5;
  localparam [4:0] ST_FINE = 5'd6;
  localparam [4:0] ST_ERROR = 5'd7;
  localparam [4:0] ST_INTEGRAL = 5'd8;
  localparam [4:0] ST_FREQ = 5'd9;
  localparam [4:0] ST_SLOPE = 5'd10;
  localparam [4:0] ST_SLOPE_WAIT = 5'd11;
  localparam [4:0] ST_TAU = 5'd12;
  localparam [4:0] ST_DELAY = 5'd13;
  localparam [4:0] ST_RATE = 5'd14;
  localparam [4:0] ST_SCO = 5'd15;
  localparam [4:0] ST_TIMING = 5'd16;
  localparam [4:0] ST_REPORT = 5'd17;
  localparam [4:0] ST_FINE_ADD = 5'd18;
  localparam [4:0] ST_INTEGRAL_ADD = 5'd19;
  localparam [4:0] ST_FREQ_ADD = 5'd20;
  localparam [4:0] ST_SCO_ADD = 5'd21;
  localparam [4:0] ST_STEP = 5'd22;

  // Rounding shift, half up, for a shift of 0 to 31
  function [WIDE_W-1:0] rnd_wide;
    input [WIDE_W-1:0] value;
    input [4:0] shift;
    reg [WIDE_W-1:0] bias;
    begin
      bias = (shift == 5'd0) ? {WIDE_W{1'b0}} : ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (shift - 5'd1));
      rnd_wide = $signed(value + bias) >>> shift;
    end
  endfunction

  function [LOOP_W-1:0] sat_loop;
    input [WIDE_W-1:0] value;
    begin
      if (!value[WIDE_W-1] && |value[WIDE_W-2:LOOP_W-1]) sat_loop = {1'b0, {(LOOP_W - 1) {1'b1}}};
      else if (value[WIDE_W-1] && !(&value[WIDE_W-2:LOOP_W-1]))
        sat_loop = {1'b1, {(LOOP_W - 1) {1'b0}}};
      else sat_loop = value[LOOP_W-1:0];
    end
  endfunction

  // Useful-part start of each symbol in the slot
  function [12:0] useful_start;
    input [3:0] sym;
    begin
      case (sym)
        4'd0: useful_start = 13'd40;
        4'd1: useful_start = 13'd588;
        4'd2: useful_start = 13'd1136;
        4'd3: useful_start = 13'd1684;
        4'd4: useful_start = 13'd2232;
        4'd5: useful_start = 13'd2780;
        4'd6: useful_start = 13'd3328;
        4'd7: useful_start = 13'd3880;
        4'd8: useful_start = 13'd4428;
        4'd9: useful_start = 13'd4976;
        4'd10: useful_start = 13'd5524;
        4'd11: useful_start = 13'd6072;
        4'd12: useful_start = 13'd6620;
        default: useful_start = 13'd7168;
      endcase
    end
  endfunction

  // Inverse symbol spacing R(k) = round(2^28 * 14 / (7680 k))
  function [19:0] phase_gain;
    input [3:0] distance;
    begin
      case (distance)
        4'd1: phase_gain = 20'd489335;
        4'd2: phase_gain = 20'd244668;
        4'd3: phase_gain = 20'd163112;
        4'd4: phase_gain = 20'd122334;
        4'd5: phase_gain = 20'd97867;
        4'd6: phase_gain = 20'd81556;
        4'd7: phase_gain = 20'd69905;
        4'd8: phase_gain = 20'd61167;
        4'd9: phase_gain = 20'd54371;
        4'd10: phase_gain = 20'd48934;
        4'd11: phase_gain = 20'd44485;
        4'd12: phase_gain = 20'd40778;
        default: phase_gain = 20'd37641;
      endcase
    end
  endfunction

  // Q(delta) = round(2^15 / delta)
  function [16:0] slope_gain;
    input [3:0] delta;
    begin
      case (delta)
        4'd1: slope_gain = 17'd32768;
        4'd2: slope_gain = 17'd16384;
        4'd3: slope_gain = 17'd10923;
        4'd4: slope_gain = 17'd8192;
        4'd5: slope_gain = 17'd6554;
        default: slope_gain = 17'd5461;
      endcase
    end
  endfunction

  // M(gap) = round(2^32 / (7680 gap))
  function [19:0] rate_gain;
    input [AGE_W-1:0] gap;
    begin
      case (gap)
        3'd1:    rate_gain = 20'd559241;
        3'd2:    rate_gain = 20'd279620;
        3'd3:    rate_gain = 20'd186414;
        default: rate_gain = 20'd139810;
      endcase
    end
  endfunction

  reg         [        4:0] close_state;
  reg         [        1:0] close_wait;
  reg         [ SLOT_W-1:0] close_slot;
  reg                       close_freq_on;
  reg                       close_sco_on;
  reg                       close_timing_on;
  reg                       close_ds_on;
  reg                       close_record_on;
  reg         [        3:0] close_kp;
  reg         [        3:0] close_ki;
  reg         [        3:0] close_ks;
  reg         [        1:0] close_kt;
  reg         [        2:0] close_hyst;
  reg                       close_clear_pending;

  // Loop state
  reg signed  [ LOOP_W-1:0] loop_f;
  reg signed  [ LOOP_W-1:0] loop_v;
  reg signed  [ LOOP_W-1:0] loop_sco;
  reg signed  [ LOOP_W-1:0] loop_f_edge0;
  reg signed  [ LOOP_W-1:0] loop_f_edge1;
  reg signed  [  TAU_W-1:0] loop_tau_ref;
  reg         [  AGE_W-1:0] loop_ref_age;
  reg                       loop_ref_valid;

  // Values of this close
  reg signed  [       23:0] close_e_cp;
  reg signed  [ANGLE_W-1:0] close_angle;
  reg signed  [ LOOP_W-1:0] close_error;
  reg signed  [ LOOP_W-1:0] close_ec;
  reg signed  [ LOOP_W-1:0] close_f;
  reg signed  [ LOOP_W-1:0] close_v;
  reg signed  [ LOOP_W-1:0] close_sco;
  reg signed  [  TAU_W-1:0] close_tau;
  reg                       close_freq_ok;
  reg                       close_sco_ok;
  reg signed  [        7:0] close_step;

  // Shared CORDIC and multiplier
  reg                       cordic_start;
  reg         [   IN_W-1:0] cordic_x;
  reg         [   IN_W-1:0] cordic_y;
  wire                      cordic_busy;
  wire                      cordic_done;
  wire        [ANGLE_W-1:0] cordic_angle;
  reg signed  [MUL_A_W-1:0] mul_a;
  reg signed  [MUL_B_W-1:0] mul_b;
  wire signed [MUL_P_W-1:0] mul_p;

  wire                      phase_ok;
  wire                      slope_ok;
  wire        [       12:0] phase_span;
  wire signed [MUL_P_W-1:0] mul_p_pred;
  wire signed [ANGLE_W-1:0] phase_wrap;
  wire signed [  MUL_P_W:0] mul_p_fine;
  wire signed [  MUL_P_W:0] mul_p_tau;
  wire signed [  MUL_P_W:0] mul_p_rate;
  wire signed [  TAU_W-1:0] tau_abs;
  wire signed [    TAU_W:0] tau_diff;
  wire signed [   DT_W-1:0] tau_step;
  wire                      gap_ok;
  wire                      loop_clear;
  wire                      ref_take;
  wire        [  AGE_W-1:0] ref_age_start;
  wire signed [ WIDE_W-1:0] wide_error;
  wire signed [ WIDE_W-1:0] wide_ec;
  wire signed [ WIDE_W-1:0] wide_v;
  wire signed [ WIDE_W-1:0] wide_f;
  wire signed [ WIDE_W-1:0] wide_rate;
  wire signed [ WIDE_W-1:0] wide_sco;
  wire signed [       22:0] ramp_half;
  wire signed [       22:0] ramp_sum;
  wire signed [ TIME_W-1:0] time_error_wide;
  wire signed [       15:0] time_error;
  wire        [       15:0] time_error_mag;
  wire signed [ TIME_W-1:0] time_step_wide;
  wire        [        4:0] ki_shift;
  wire                      timing_present;
  reg signed  [ WIDE_W-1:0] close_term;
  reg signed  [       15:0] close_time_error;
  wire signed [ WIDE_W-1:0] round_in;
  wire        [        4:0] round_shift;
  wire signed [ WIDE_W-1:0] round_out;
  wire        [       19:0] phase_gain_value;
  wire        [       16:0] slope_gain_value;
  wire        [       19:0] rate_gain_value;
  wire signed [ LOOP_W-1:0] sat_ec;
  wire signed [ LOOP_W-1:0] sat_v;
  wire signed [ LOOP_W-1:0] sat_f;
  wire signed [ LOOP_W-1:0] sat_sco;
  wire                      trk_close_load;
  wire                      trk_close_clk;

  // Clock the engine only while it runs or loads its loop state
  assign trk_close_load = srst || start || boundary || clear || close_clear_pending || busy;

  snp_clk_gate u_gate_close (
      .clk    (clk),
      .en     (trk_close_load),
      .test_en(test_en),
      .gclk   (trk_close_clk)
  );

  snp_trk_cordic u_cordic (
      .clk  (trk_close_clk),
      .rst_n(rst_n),
      .srst (srst),
      .start(cordic_start),
      .x    (cordic_x),
      .y    (cordic_y),
      .busy (cordic_busy),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  snp_mul #(
      .A_WIDTH(MUL_A_W),
      .B_WIDTH(MUL_B_W)
  ) u_mul (
      .clk(trk_close_clk),
      .a  (mul_a),
      .b  (mul_b),
      .p  (mul_p)
  );

  // Call the functions outside the clocked blocks, because Yosys turns the
  // variables of a function called inside one into flops with several drivers
  assign phase_gain_value = phase_gain(phase_dist);
  assign slope_gain_value = slope_gain(slope_delta);
  assign rate_gain_value = rate_gain(loop_ref_age);
  assign sat_ec = sat_loop(wide_ec);
  assign sat_v = sat_loop(wide_v);
  assign sat_f = sat_loop(wide_f);
  assign sat_sco = sat_loop(wide_sco);

  // Measurement checks
  assign phase_ok = phase_present && phase_dist != 4'd0 && phase_dist <= phase_sym;
  assign slope_ok = slope_present && slope_delta != 4'd0 && slope_delta <= SNP_TRK_DELTA_MAX[3:0];
  assign phase_span = useful_start(phase_sym) - useful_start(phase_sym - phase_dist);
  assign gap_ok = loop_ref_valid && loop_ref_age != {AGE_W{1'b0}} &&
      loop_ref_age <= SNP_TRK_GAP_MAX[AGE_W-1:0];
  assign timing_present = prof_present && (close_timing_on || close_ds_on);
  assign ki_shift = {1'b0, close_ki};

  // Frequency error arithmetic
  assign mul_p_pred = (mul_p + 45'sd2048) >>> 12;
  assign phase_wrap = close_angle - mul_p_pred[ANGLE_W-1:0];
  assign mul_p_fine = ($signed({mul_p[MUL_P_W-1], mul_p}) + 46'sd32768) >>> 16;
  assign wide_error = {{(WIDE_W - 24) {close_e_cp[23]}}, close_e_cp} + close_term;
  assign wide_ec = {{2{close_error[LOOP_W-1]}}, close_error} -
      ({{2{loop_f[LOOP_W-1]}}, loop_f} - {{2{loop_f_edge1[LOOP_W-1]}}, loop_f_edge1});
  assign wide_v = {{2{loop_v[LOOP_W-1]}}, loop_v} + close_term;
  assign wide_f = {{2{loop_f[LOOP_W-1]}}, loop_f} + close_term + {{2{close_v[LOOP_W-1]}}, close_v};

  // One rounding shifter for the integral, proportional and drift terms
  assign round_in = (close_state == ST_SCO) ? close_term : {{2{close_ec[LOOP_W-1]}}, close_ec};
  assign round_shift = (close_state == ST_INTEGRAL) ? ki_shift :
      (close_state == ST_FREQ) ? {1'b0, close_kp} : {1'b0, close_ks};
  assign round_out = rnd_wide(round_in, round_shift);

  // Delay and drift arithmetic
  assign mul_p_tau = ($signed({mul_p[MUL_P_W-1], mul_p}) + 46'sd512) >>> 10;
  assign ramp_sum = {slope_ramp[21], slope_ramp} + {slope_ramp_last[21], slope_ramp_last} + 23'sd1;
  assign tau_abs = -mul_p_tau[TAU_W-1:0] + {{(TAU_W - 22) {ramp_sum[22]}}, ramp_sum[22:1]} +
      {d_slot[15], d_slot[15], d_slot, 16'd0};
  assign tau_diff = {close_tau[TAU_W-1], close_tau} - {loop_tau_ref[TAU_W-1], loop_tau_ref};
  assign tau_step = (tau_diff > 35'sd8388607) ? 24'sd8388607 :
      (tau_diff < -35'sd8388608) ? -24'sd8388608 : tau_diff[DT_W-1:0];
  assign mul_p_rate = ($signed({mul_p[MUL_P_W-1], mul_p}) + 46'sd32768) >>> 16;
  assign wide_rate = mul_p_rate[WIDE_W-1:0] - {{2{loop_sco[LOOP_W-1]}}, loop_sco};
  assign wide_sco = {{2{loop_sco[LOOP_W-1]}}, loop_sco} + close_term;

  // Timing error after the steps already decided
  assign ramp_half = slope_present ? {slope_ramp[21], slope_ramp} + 23'sd32768 : 23'sd0;
  assign time_error_wide = {{(TIME_W - 8) {prof_first[7]}}, prof_first} +
      {{(TIME_W - 7) {ramp_half[22]}}, ramp_half[22:16]} -
      ({{2{d_next[15]}}, d_next} - {{2{d_slot[15]}}, d_slot});
  assign time_error = (time_error_wide > 18'sd32767) ? 16'sd32767 :
      (time_error_wide < -18'sd32768) ? -16'sd32768 : time_error_wide[15:0];
  assign time_error_mag = close_time_error[15] ? -close_time_error : close_time_error;
  assign time_step_wide = $signed(
      {close_time_error[15], close_time_error[15], close_time_error} +
      ((close_kt == 2'd0) ? 18'd0 : (18'd1 << (close_kt - 2'd1)))
  ) >>> close_kt;

  // Sequence
  always @(posedge trk_close_clk or negedge rst_n) begin
    if (!rst_n) begin
      close_state  <= ST_IDLE;
      close_wait   <= 2'd0;
      cordic_start <= 1'b0;
    end else if (srst) begin
      close_state  <= ST_IDLE;
      close_wait   <= 2'd0;
      cordic_start <= 1'b0;
    end else begin
      cordic_start <= 1'b0;
      close_wait   <= 2'd0;
      case (close_state)
        ST_IDLE: begin
          if (start) close_state <= ST_CP;
        end
        ST_CP: begin
          if (cp_present) begin
            cordic_start <= 1'b1;
            close_state  <= ST_CP_WAIT;
          end else begin
            close_state <= ST_PHASE;
          end
        end
        ST_CP_WAIT: begin
          if (cordic_done) close_state <= ST_PHASE;
        end
        ST_PHASE: begin
          if (phase_ok) begin
            cordic_start <= 1'b1;
            close_state  <= ST_PHASE_WAIT;
          end else begin
            close_state <= ST_ERROR;
          end
        end
        ST_PHASE_WAIT: begin
          if (cordic_done) close_state <= ST_PRED;
        end
        ST_PRED: begin
          close_wait <= close_wait + 1'b1;
          if (close_wait == 2'd3) close_state <= ST_FINE;
        end
        ST_FINE: begin
          close_wait <= close_wait + 1'b1;
          if (close_wait == 2'd2) close_state <= ST_FINE_ADD;
        end
        ST_FINE_ADD: close_state <= ST_ERROR;
        ST_ERROR: close_state <= ST_INTEGRAL;
        ST_INTEGRAL: close_state <= ST_INTEGRAL_ADD;
        ST_INTEGRAL_ADD: close_state <= ST_FREQ;
        ST_FREQ: close_state <= ST_FREQ_ADD;
        ST_FREQ_ADD: close_state <= ST_SLOPE;
        ST_SLOPE: begin
          if (slope_ok) begin
            cordic_start <= 1'b1;
            close_state  <= ST_SLOPE_WAIT;
          end else begin
            close_state <= ST_TIMING;
          end
        end
        ST_SLOPE_WAIT: begin
          if (cordic_done) close_state <= ST_TAU;
        end
        ST_TAU: begin
          close_wait <= close_wait + 1'b1;
          if (close_wait == 2'd2) close_state <= ST_DELAY;
        end
        ST_DELAY: close_state <= gap_ok ? ST_RATE : ST_TIMING;
        ST_RATE: begin
          close_wait <= close_wait + 1'b1;
          if (close_wait == 2'd2) close_state <= ST_SCO;
        end
        ST_SCO: close_state <= ST_SCO_ADD;
        ST_SCO_ADD: close_state <= ST_TIMING;
        ST_TIMING: close_state <= ST_STEP;
        ST_STEP: close_state <= ST_REPORT;
        default: close_state <= ST_IDLE;
      endcase
    end
  end

  // Configuration of this close
  always @(posedge trk_close_clk) begin
    if (close_state == ST_IDLE && start) begin
      close_slot <= slot;
      close_freq_on <= cfg_freq;
      close_sco_on <= cfg_sco;
      close_timing_on <= cfg_timing;
      close_ds_on <= cfg_ds_class;
      close_record_on <= cfg_record;
      close_kp <= cfg_gains[SNP_TRK_KP_LSB+:SNP_TRK_KP_W];
      close_ki <= cfg_gains[SNP_TRK_KI_LSB+:SNP_TRK_KI_W];
      close_ks <= cfg_gains[SNP_TRK_KS_LSB+:SNP_TRK_KS_W];
      close_kt <= cfg_gains[SNP_TRK_KT_LSB+:SNP_TRK_KT_W];
      close_hyst <= cfg_gains[SNP_TRK_HYST_LSB+:SNP_TRK_HYST_W];
    end
  end

  // CORDIC operands
  always @(posedge trk_close_clk) begin
    case (close_state)
      ST_CP: begin
        cordic_x <= cp_re;
        cordic_y <= cp_im;
      end
      ST_PHASE: begin
        cordic_x <= {{(IN_W - 32) {phase_re[31]}}, phase_re};
        cordic_y <= {{(IN_W - 32) {phase_im[31]}}, phase_im};
      end
      ST_SLOPE: begin
        cordic_x <= {{(IN_W - 36) {slope_re[35]}}, slope_re};
        cordic_y <= {{(IN_W - 36) {slope_im[35]}}, slope_im};
      end
      default: begin
        cordic_x <= cordic_x;
        cordic_y <= cordic_y;
      end
    endcase
  end

  // Multiplier operands: e_cp * span, wrap * R(k), angle * Q(delta), dt * M(gap)
  always @(posedge trk_close_clk) begin
    if (close_state == ST_PHASE_WAIT && cordic_done) begin
      mul_a <= close_e_cp;
      mul_b <= {8'd0, phase_span};
    end else if (close_state == ST_PRED && close_wait == 2'd2) begin
      mul_a <= {{(MUL_A_W - ANGLE_W) {phase_wrap[ANGLE_W-1]}}, phase_wrap};
      mul_b <= {1'b0, phase_gain_value};
    end else if (close_state == ST_SLOPE_WAIT && cordic_done) begin
      mul_a <= {{(MUL_A_W - ANGLE_W) {cordic_angle[ANGLE_W-1]}}, cordic_angle};
      mul_b <= {{(MUL_B_W - 17) {1'b0}}, slope_gain_value};
    end else if (close_state == ST_DELAY) begin
      mul_a <= tau_step;
      mul_b <= {1'b0, rate_gain_value};
    end
  end

  // Angles and loop arithmetic
  always @(posedge trk_close_clk) begin
    case (close_state)
      ST_IDLE: begin
        close_e_cp <= 24'sd0;
        close_freq_ok <= 1'b0;
        close_sco_ok <= 1'b0;
        close_f <= loop_f;
        close_v <= loop_v;
        close_sco <= loop_sco;
      end
      ST_CP_WAIT: begin
        if (cordic_done) begin
          close_e_cp <= -{{4{cordic_angle[ANGLE_W-1]}}, cordic_angle} <<< 3;
          close_error <= -{{(LOOP_W - ANGLE_W) {cordic_angle[ANGLE_W-1]}}, cordic_angle} <<< 3;
          close_freq_ok <= 1'b1;
        end
      end
      ST_CP: begin
        if (!cp_present) close_error <= {LOOP_W{1'b0}};
      end
      ST_PHASE_WAIT: begin
        if (cordic_done) close_angle <= cordic_angle;
      end
      ST_FINE: begin
        if (close_wait == 2'd2) close_term <= mul_p_fine[WIDE_W-1:0];
      end
      ST_FINE_ADD: begin
        close_error   <= wide_error[LOOP_W-1:0];
        close_freq_ok <= 1'b1;
      end
      ST_ERROR: begin
        close_ec <= sat_ec;
      end
      ST_INTEGRAL, ST_FREQ, ST_SCO: begin
        close_term <= round_out;
      end
      ST_INTEGRAL_ADD: begin
        if (close_ki != 4'd0) close_v <= sat_v;
      end
      ST_FREQ_ADD: begin
        close_f <= sat_f;
      end
      ST_TAU: begin
        if (close_wait == 2'd2) close_tau <= tau_abs;
      end
      ST_RATE: begin
        if (close_wait == 2'd2) close_term <= wide_rate;
      end
      ST_SCO_ADD: begin
        close_sco <= sat_sco;
        close_sco_ok <= 1'b1;
      end
      ST_TIMING: begin
        close_time_error <= time_error;
      end
      default: begin
      end
    endcase
  end

  // Timing step with hysteresis
  always @(posedge trk_close_clk) begin
    if (close_state == ST_STEP) begin
      if (time_error_mag <= {13'd0, close_hyst}) begin
        close_step <= 8'sd0;
      end else if (time_step_wide > 18'sd127) begin
        close_step <= 8'sd127;
      end else if (time_step_wide < -18'sd128) begin
        close_step <= -8'sd128;
      end else begin
        close_step <= time_step_wide[7:0];
      end
    end
  end

  assign loop_clear = (clear || close_clear_pending) && (close_state == ST_IDLE || srst);
  assign ref_take = close_state == ST_REPORT && !srst && !clear && slope_ok;
  assign ref_age_start = ref_take ? {AGE_W{1'b0}} : loop_ref_age;

  // Take the delay reference on report and age it at each boundary. A
  // reference taken in a boundary cycle is one boundary old after it.
  always @(posedge trk_close_clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_tau_ref   <= {TAU_W{1'b0}};
      loop_ref_age   <= {AGE_W{1'b0}};
      loop_ref_valid <= 1'b0;
    end else if (loop_clear) begin
      loop_ref_valid <= 1'b0;
    end else begin
      if (ref_take) begin
        loop_tau_ref   <= close_tau;
        loop_ref_age   <= {AGE_W{1'b0}};
        loop_ref_valid <= 1'b1;
      end

      // Forget the reference at the boundary that ends the slot opened by a
      // restart, not at the restart itself. The slot before the restart
      // closes after the restart boundary and takes a reference from before
      // the break, which must not reach the next close.
      if (boundary) begin
        if (slot_restart) loop_ref_valid <= 1'b0;
        if (ref_age_start != AGE_MAX) loop_ref_age <= ref_age_start + 1'b1;
      end
    end
  end

  // Commit on report, and clear the loop state on CLEAR
  always @(posedge trk_close_clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_f <= {LOOP_W{1'b0}};
      loop_v <= {LOOP_W{1'b0}};
      loop_sco <= {LOOP_W{1'b0}};
      loop_f_edge0 <= {LOOP_W{1'b0}};
      loop_f_edge1 <= {LOOP_W{1'b0}};
      close_clear_pending <= 1'b0;
      trk_meas_valid <= 1'b0;
      trk_meas_slot <= {SLOT_W{1'b0}};
      trk_meas_freq <= 1'b0;
      trk_meas_sco <= 1'b0;
      trk_meas_timing <= 1'b0;
      trk_timing_step <= 8'd0;
      trk_ds_class <= 2'd0;
      trk_rec_valid <= 1'b0;
      trk_rec_data <= 128'd0;
    end else begin
      trk_meas_valid <= 1'b0;
      trk_rec_valid  <= 1'b0;
      if (loop_clear) begin
        loop_f <= {LOOP_W{1'b0}};
        loop_v <= {LOOP_W{1'b0}};
        loop_sco <= {LOOP_W{1'b0}};
        loop_f_edge0 <= {LOOP_W{1'b0}};
        loop_f_edge1 <= {LOOP_W{1'b0}};
        close_clear_pending <= 1'b0;
      end else if (clear) begin
        close_clear_pending <= 1'b1;
      end else if (close_state == ST_REPORT && !srst) begin
        if (close_freq_on && close_freq_ok) begin
          loop_f <= close_f;
          loop_v <= close_v;
        end
        if (close_sco_on && close_sco_ok) loop_sco <= close_sco;
        trk_meas_valid <= 1'b1;
        trk_meas_slot <= close_slot;
        trk_meas_freq <= close_freq_on && close_freq_ok;
        trk_meas_sco <= close_sco_on && close_sco_ok;
        trk_meas_timing <= timing_present;
        if (timing_present) trk_timing_step <= close_timing_on ? close_step : 8'sd0;
        if (prof_present && close_ds_on) trk_ds_class <= prof_class;
        trk_rec_valid <= close_record_on;
        trk_rec_data <= {
          (prof_present ? {7'd0, prof_spread} : 16'd0),
          (prof_present ? {{4{prof_first[7]}}, prof_first, 4'd0} : 16'd0),
          ((close_sco_on && close_sco_ok) ? close_sco : loop_sco),
          ((close_freq_on && close_freq_ok) ? close_f : loop_f),
          1'b1,
          1'b0,
          SNP_MEAS_TRACK,
          4'd0,
          5'd0,
          ((prof_present && close_ds_on) ? prof_class : trk_ds_class),
          timing_present,
          close_sco_on && close_sco_ok,
          close_freq_on && close_freq_ok,
          close_slot
        };
      end

      // Keep the corrections in effect during the current and previous slot
      if (boundary && !(clear || close_clear_pending)) begin
        loop_f_edge1 <= loop_f_edge0;
        loop_f_edge0 <= loop_f;
      end
    end
  end

  assign busy = (close_state != ST_IDLE) || cordic_busy || trk_meas_valid;
  assign trk_freq = loop_f;
  assign trk_sco = loop_sco;

endmodule
