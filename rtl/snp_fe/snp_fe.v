// Front end

module snp_fe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire        seq_smp_valid,
    input  wire [47:0] seq_smp_data,
    input  wire [63:0] seq_smp_index,
    input  wire        seq_smp_sym_start,
    input  wire [ 3:0] seq_smp_sym,
    input  wire [ 9:0] seq_smp_sym_len,
    input  wire        seq_smp_boundary,
    input  wire [ 9:0] seq_smp_skip,
    input  wire [31:0] seq_smp_skip_phase,
    input  wire        seq_gain_hold,
    input  wire [ 3:0] cfg_dc_shift,
    input  wire [ 4:0] cfg_iq_step,
    input  wire        cfg_iq_enable,
    input  wire        cfg_iq_freeze,
    input  wire        cfg_agc_enable,
    input  wire [ 4:0] cfg_agc_manual,
    input  wire [ 5:0] cfg_agc_target,
    input  wire [ 3:0] cfg_agc_hyst,
    input  wire [ 4:0] cfg_agc_min,
    input  wire [ 4:0] cfg_agc_max,
    input  wire [ 7:0] cfg_agc_latency,
    input  wire [31:0] cfg_nco_inc,
    output wire        fe_buf_we,
    output wire [10:0] fe_buf_addr,
    output wire [63:0] fe_buf_wdata,
    output wire        fe_pss_valid,
    output wire [63:0] fe_pss_data,
    output wire        fe_sym_valid,
    output wire [ 3:0] fe_sym_index,
    output wire [ 4:0] fe_sym_gain,
    output wire [ 3:0] fe_sym_shift0,
    output wire [ 3:0] fe_sym_shift1,
    output reg  [ 4:0] fe_gain,
    output wire [ 5:0] fe_agc_level,
    output wire        fe_idle
);

  `include "snp_defs.vh"

  localparam integer LEN_W = 10;
  localparam [31:0] SPAN_WORD = SNP_FFT_N + SNP_CP_SHORT;
  localparam [LEN_W-1:0] SPAN_SHORT = SPAN_WORD[LEN_W-1:0];
  localparam [31:0] PHASE_HALF_STEP = 32'h0020_0000;
  localparam integer DC_COUNT_W = 15;
  localparam [SNP_SHIFT_W-1:0] DC_GEAR_START = 4'd6;

  // Capture the sample
  reg fe_issue_s1;
  reg fe_issue_s2;
  reg [47:0] fe_adc_s1;
  reg [SNP_BUF_ADDR_W-1:0] fe_addr_s1;
  reg fe_start_s1;
  reg [SNP_SYM_W-1:0] fe_sym_s1;
  reg [LEN_W-1:0] fe_len_s1;
  reg [LEN_W-1:0] fe_skip_s1;
  reg fe_gain_hold_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_issue_s1 <= 1'b0;
      fe_issue_s2 <= 1'b0;
    end else begin
      fe_issue_s1 <= seq_smp_valid;
      fe_issue_s2 <= fe_issue_s1;
    end
  end

  // Hold the loop gates open in reset from a registered flag, so that no net
  // of the top reset synchronizer reaches a gate enable. The flag stays high
  // for one cycle after rst_n rises, so every group on these gates keeps its
  // load condition inside its process.
  (* keep = 1 *) reg fe_reset_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_reset_open <= 1'b1;
    end else begin
      fe_reset_open <= 1'b0;
    end
  end

  // Group clocks: the sample and its configuration, the stage-2 copy, the
  // NCO phase, the closing tags of a symbol and the per-sample control
  wire fe_phase_load = fe_issue_s1 || seq_smp_valid || fe_reset_open;
  wire fe_close_load;
  wire fe_capture_clk;
  wire fe_s2_clk;
  wire fe_phase_clk;
  wire fe_close_clk;
  wire fe_control_clk;

  snp_clk_gate u_gate_capture (
      .clk    (clk),
      .en     (seq_smp_valid),
      .test_en(test_en),
      .gclk   (fe_capture_clk)
  );

  snp_clk_gate u_gate_s2 (
      .clk    (clk),
      .en     (fe_issue_s1),
      .test_en(test_en),
      .gclk   (fe_s2_clk)
  );

  // The phase gate also opens in reset, so that its reset needs no edge of its own
  snp_clk_gate u_gate_phase (
      .clk    (clk),
      .en     (fe_phase_load),
      .test_en(test_en),
      .gclk   (fe_phase_clk)
  );

  snp_clk_gate u_gate_close (
      .clk    (clk),
      .en     (fe_close_load),
      .test_en(test_en),
      .gclk   (fe_close_clk)
  );

  always @(posedge fe_capture_clk) begin
    fe_adc_s1       <= seq_smp_data;
    fe_addr_s1      <= seq_smp_index[SNP_BUF_ADDR_W-1:0];
    fe_start_s1     <= seq_smp_sym_start;
    fe_sym_s1       <= seq_smp_sym;
    fe_len_s1       <= seq_smp_sym_len;
    fe_gain_hold_s1 <= seq_gain_hold;
  end

  // Take the configuration before a commit in this cycle, which applies from the next sample on
  reg [3:0] fe_dc_shift_s1;
  reg [4:0] fe_iq_step_s1;
  reg fe_iq_enable_s1;
  reg fe_iq_freeze_s1;
  reg fe_agc_enable_s1;
  reg [SNP_GAIN_W-1:0] fe_agc_manual_s1;
  reg [5:0] fe_agc_target_s1;
  reg [3:0] fe_agc_hyst_s1;
  reg [SNP_GAIN_W-1:0] fe_agc_min_s1;
  reg [SNP_GAIN_W-1:0] fe_agc_max_s1;
  reg [7:0] fe_agc_latency_s1;

  always @(posedge fe_capture_clk) begin
    fe_dc_shift_s1    <= cfg_dc_shift;
    fe_iq_step_s1     <= cfg_iq_step;
    fe_iq_enable_s1   <= cfg_iq_enable;
    fe_iq_freeze_s1   <= cfg_iq_freeze;
    fe_agc_enable_s1  <= cfg_agc_enable;
    fe_agc_manual_s1  <= cfg_agc_manual;
    fe_agc_target_s1  <= cfg_agc_target;
    fe_agc_hyst_s1    <= cfg_agc_hyst;
    fe_agc_min_s1     <= cfg_agc_min;
    fe_agc_max_s1     <= cfg_agc_max;
    fe_agc_latency_s1 <= cfg_agc_latency;
  end

  // Symbol timing, which also counts the samples snp_fe did not take
  reg fe_in_sym;
  reg [LEN_W-1:0] fe_left;
  wire fe_skipped = fe_skip_s1 != {LEN_W{1'b0}};
  wire fe_start = fe_start_s1 && fe_len_s1 != {LEN_W{1'b0}};
  wire fe_cut = fe_len_s1 < SPAN_SHORT;
  wire fe_start_whole = fe_start && !fe_cut;
  wire fe_start_cut = fe_start && fe_cut;
  wire fe_in_sym_kept = fe_in_sym && fe_left > fe_skip_s1;
  wire fe_in_sym_now = fe_start || fe_in_sym_kept;
  wire [LEN_W-1:0] fe_left_kept = fe_left - fe_skip_s1 - 1'b1;
  wire [LEN_W-1:0] fe_left_after = fe_start ? fe_len_s1 - 1'b1 : (fe_in_sym_kept ? fe_left_kept : {LEN_W{1'b0}});

  // Give a symbol shorter than 548 samples no drive point. Its FFT window runs
  // past its end, so a change landing there would corrupt it, and the change
  // stays armed for the next symbol.
  reg fe_sym_cut;
  wire fe_cut_now = fe_start ? fe_cut : fe_sym_cut;
  wire fe_drive_point = fe_in_sym_now && !fe_cut_now && fe_left_after == {2'b00, fe_agc_latency_s1};

  // Gain change state
  reg fe_armed;
  reg [SNP_GAIN_W-1:0] fe_armed_gain;
  reg fe_flight;
  reg [7:0] fe_land_count;
  reg [SNP_GAIN_W-1:0] fe_adc_gain;
  wire fe_decide_change;
  wire [SNP_GAIN_W-1:0] fe_decide_gain;
  wire fe_land = fe_flight && {2'b00, fe_land_count} <= fe_skip_s1;
  wire fe_waiting = fe_armed || (fe_flight && !fe_land);
  wire fe_drive = fe_issue_s1 && fe_armed && fe_drive_point && !fe_gain_hold_s1;
  wire [SNP_GAIN_W-1:0] fe_gain_now = fe_land ? fe_gain : fe_adc_gain;

  // Measurement window, closed by a sample not taken
  reg fe_measure_open;
  wire fe_measure_now = !seq_srst && (fe_start_whole || (fe_measure_open && fe_in_sym && !fe_skipped && !fe_start));
  wire fe_last_now = fe_measure_now && fe_left_after == {LEN_W{1'b0}};

  // A symbol shorter than 548 samples, which the next boundary has cut, is
  // measured over 548 samples from its start in a window of its own, because
  // its FFT window runs on past that boundary
  reg fe_tail_open;
  reg [LEN_W-1:0] fe_tail_left;
  wire fe_tail_now = !seq_srst && (fe_start_cut || (fe_tail_open && !fe_skipped));
  wire [LEN_W-1:0] fe_tail_left_after = fe_start_cut ? SPAN_SHORT - 1'b1 : fe_tail_left - 1'b1;
  wire fe_tail_last_now = fe_tail_now && fe_tail_left_after == {LEN_W{1'b0}};

  // Load the per-sample control on samples, the soft reset and gain decisions
  wire fe_control_load = seq_smp_valid || fe_issue_s1 || seq_srst || fe_decide_change || fe_reset_open;

  snp_clk_gate u_gate_control (
      .clk    (clk),
      .en     (fe_control_load),
      .test_en(test_en),
      .gclk   (fe_control_clk)
  );

  always @(posedge fe_control_clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_skip_s1 <= {LEN_W{1'b0}};
    end else if (seq_smp_valid) begin
      fe_skip_s1 <= seq_smp_skip;
    end
  end

  always @(posedge fe_control_clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_in_sym       <= 1'b0;
      fe_left         <= {LEN_W{1'b0}};
      fe_sym_cut      <= 1'b0;
      fe_measure_open <= 1'b0;
      fe_tail_open    <= 1'b0;
      fe_tail_left    <= {LEN_W{1'b0}};
    end else begin
      if (fe_issue_s1) begin
        fe_in_sym  <= fe_in_sym_now && fe_left_after != {LEN_W{1'b0}};
        fe_left    <= fe_left_after;
        fe_sym_cut <= fe_cut_now;
      end
      if (seq_srst) begin
        fe_measure_open <= 1'b0;
        fe_tail_open    <= 1'b0;
      end else if (fe_issue_s1) begin
        fe_measure_open <= fe_measure_now && !fe_last_now;
        fe_tail_open    <= fe_tail_now && !fe_tail_last_now;
        fe_tail_left    <= fe_tail_left_after;
      end
    end
  end

  // Land, drive and arm gain changes. A change lands on the first sample
  // taken at or after its landing sample.
  always @(posedge fe_control_clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_gain       <= {SNP_GAIN_W{1'b0}};
      fe_adc_gain   <= {SNP_GAIN_W{1'b0}};
      fe_armed      <= 1'b0;
      fe_armed_gain <= {SNP_GAIN_W{1'b0}};
      fe_flight     <= 1'b0;
      fe_land_count <= 8'd0;
    end else begin
      if (fe_issue_s1 && fe_land) begin
        fe_adc_gain <= fe_gain;
        fe_flight   <= 1'b0;
      end else if (fe_issue_s1 && fe_flight) begin
        fe_land_count <= fe_land_count - fe_skip_s1[7:0] - 1'b1;
      end
      if (fe_drive) begin
        fe_gain       <= fe_armed_gain;
        fe_armed      <= 1'b0;
        fe_flight     <= 1'b1;
        fe_land_count <= fe_agc_latency_s1;
      end else if (fe_decide_change && !fe_armed && !fe_flight) begin
        fe_armed      <= 1'b1;
        fe_armed_gain <= fe_decide_gain;
      end
    end
  end

  // Count the samples taken with DC removal on, stopping once the gear has
  // reached the largest DC_SHIFT. A sample with DC removal off clears the count
  // with the estimates.
  reg [DC_COUNT_W-1:0] fe_dc_count;
  wire fe_dc_on_s1 = fe_dc_shift_s1 != {SNP_SHIFT_W{1'b0}};

  always @(posedge fe_control_clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_count <= {DC_COUNT_W{1'b0}};
    end else if (fe_issue_s1) begin
      if (!fe_dc_on_s1) begin
        fe_dc_count <= {DC_COUNT_W{1'b0}};
      end else if (!fe_dc_count[DC_COUNT_W-1]) begin
        fe_dc_count <= fe_dc_count + 1'b1;
      end
    end
  end

  // Pick the DC shift of the sample: the acquisition gear, at most DC_SHIFT
  function [SNP_SHIFT_W-1:0] fe_bit_length;
    input [DC_COUNT_W-1:0] value;
    integer bit_index;
    begin
      fe_bit_length = {SNP_SHIFT_W{1'b0}};
      for (bit_index = 0; bit_index < DC_COUNT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          fe_bit_length = bit_index[SNP_SHIFT_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  wire [SNP_SHIFT_W-1:0] fe_dc_length = fe_bit_length(fe_dc_count);
  wire [SNP_SHIFT_W-1:0] fe_dc_gear = fe_dc_length > DC_GEAR_START ? fe_dc_length : DC_GEAR_START;
  wire [SNP_SHIFT_W-1:0] fe_dc_shift_now = fe_dc_shift_s1 > fe_dc_gear ? fe_dc_gear : fe_dc_shift_s1;

  // Collect the symbol's tags
  reg [SNP_SYM_W-1:0] fe_open_sym;
  reg [SNP_GAIN_W-1:0] fe_open_gain;
  reg [SNP_SYM_W-1:0] fe_close_sym;
  reg [SNP_GAIN_W-1:0] fe_close_gain;
  reg fe_close_taint;
  reg [SNP_SYM_W-1:0] fe_tail_sym;
  reg [SNP_GAIN_W-1:0] fe_tail_gain;
  reg fe_close_agc_enable;
  reg [SNP_GAIN_W-1:0] fe_close_agc_manual;
  reg [5:0] fe_close_agc_target;
  reg [3:0] fe_close_agc_hyst;
  reg [SNP_GAIN_W-1:0] fe_close_agc_min;
  reg [SNP_GAIN_W-1:0] fe_close_agc_max;

  always @(posedge fe_s2_clk) begin
    if (fe_issue_s1 && fe_start) begin
      fe_open_sym  <= fe_sym_s1;
      fe_open_gain <= fe_gain_now;
    end
    if (fe_issue_s1 && fe_start_cut) begin
      fe_tail_sym  <= fe_sym_s1;
      fe_tail_gain <= fe_gain_now;
    end
  end

  assign fe_close_load = fe_issue_s1 && fe_last_now;

  always @(posedge fe_close_clk) begin
    fe_close_sym        <= fe_start ? fe_sym_s1 : fe_open_sym;
    fe_close_gain       <= fe_start ? fe_gain_now : fe_open_gain;
    fe_close_taint      <= fe_waiting;
    fe_close_agc_enable <= fe_agc_enable_s1;
    fe_close_agc_manual <= fe_agc_manual_s1;
    fe_close_agc_target <= fe_agc_target_s1;
    fe_close_agc_hyst   <= fe_agc_hyst_s1;
    fe_close_agc_min    <= fe_agc_min_s1;
    fe_close_agc_max    <= fe_agc_max_s1;
  end

  // Add the increments of the samples not taken with the sample, then take
  // the phase for the sample and step by the increment in force after it
  reg  [SNP_PHASE_W-1:0] fe_phase;
  reg  [            9:0] fe_nco_index_s2;
  wire [SNP_PHASE_W-1:0] fe_phase_round = fe_phase + PHASE_HALF_STEP;
  wire [SNP_PHASE_W-1:0] fe_phase_step = fe_issue_s1 ? cfg_nco_inc : seq_smp_skip_phase;

  always @(posedge fe_phase_clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_phase        <= {SNP_PHASE_W{1'b0}};
      fe_nco_index_s2 <= 10'd0;
    end else begin
      if (fe_issue_s1 || seq_smp_valid) begin
        fe_phase <= fe_phase + fe_phase_step;
      end
      if (fe_issue_s1) begin
        fe_nco_index_s2 <= fe_phase_round[31:22];
      end
    end
  end

  // Per-sample configuration and tags
  reg [3:0] fe_dc_shift_s2;
  reg [4:0] fe_iq_step_s2;
  reg fe_iq_enable_s2;
  reg fe_iq_freeze_s2;
  reg [5:0] fe_tag_s2;
  reg [SNP_BUF_ADDR_W-1:0] fe_addr_s2;
  reg fe_land_s2;
  reg [SNP_GAIN_W:0] fe_land_step_s2;

  // Tag the sample for the symbol and tail measurements
  wire [5:0] fe_tag_s1 = {
    fe_tail_last_now,
    fe_tail_now,
    fe_start_cut && fe_tail_now,
    fe_last_now,
    fe_measure_now,
    fe_start && fe_measure_now
  };

  always @(posedge fe_s2_clk) begin
    fe_dc_shift_s2  <= fe_dc_shift_now;
    fe_iq_step_s2   <= fe_iq_step_s1;
    fe_iq_enable_s2 <= fe_iq_enable_s1;
    fe_iq_freeze_s2 <= fe_iq_freeze_s1;
    fe_tag_s2       <= fe_tag_s1;
    fe_addr_s2      <= fe_addr_s1;
    fe_land_s2      <= fe_land;
    fe_land_step_s2 <= {1'b0, fe_gain} - {1'b0, fe_adc_gain};
  end

  // Oscillator table, clocked once after each new index
  wire [15:0] fe_cos;
  wire [15:0] fe_sin;
  wire fe_sincos_clk;

  snp_clk_gate u_gate_sincos (
      .clk    (clk),
      .en     (fe_issue_s2),
      .test_en(test_en),
      .gclk   (fe_sincos_clk)
  );

  snp_sincos u_sincos (
      .clk  (fe_sincos_clk),
      .phase(fe_nco_index_s2),
      .cos  (fe_cos),
      .sin  (fe_sin)
  );

  // Sample path
  wire        fe_meas_valid_s13;
  wire        fe_meas_ant_s13;
  wire [ 5:0] fe_meas_tag_s13;
  wire [14:0] fe_meas_peak_s13;
  wire [15:0] fe_meas_power_s13;
  wire        fe_path_busy;

  snp_fe_path u_path (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .fe_issue_s1      (fe_issue_s1),
      .fe_adc_s1        (fe_adc_s1),
      .fe_addr_s2       (fe_addr_s2),
      .fe_dc_shift_s2   (fe_dc_shift_s2),
      .fe_iq_step_s2    (fe_iq_step_s2),
      .fe_iq_enable_s2  (fe_iq_enable_s2),
      .fe_iq_freeze_s2  (fe_iq_freeze_s2),
      .fe_tag_s2        (fe_tag_s2),
      .fe_land_s2       (fe_land_s2),
      .fe_land_step_s2  (fe_land_step_s2),
      .fe_cos           (fe_cos),
      .fe_sin           (fe_sin),
      .fe_pss_valid     (fe_pss_valid),
      .fe_pss_data      (fe_pss_data),
      .fe_buf_we        (fe_buf_we),
      .fe_buf_addr      (fe_buf_addr),
      .fe_buf_wdata     (fe_buf_wdata),
      .fe_meas_valid_s13(fe_meas_valid_s13),
      .fe_meas_ant_s13  (fe_meas_ant_s13),
      .fe_meas_tag_s13  (fe_meas_tag_s13),
      .fe_meas_peak_s13 (fe_meas_peak_s13),
      .fe_meas_power_s13(fe_meas_power_s13),
      .fe_path_busy     (fe_path_busy)
  );

  // Symbol records and level decisions
  wire fe_sym_busy;

  snp_fe_sym u_sym (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .seq_srst           (seq_srst),
      .fe_meas_valid_s13  (fe_meas_valid_s13),
      .fe_meas_ant_s13    (fe_meas_ant_s13),
      .fe_meas_tag_s13    (fe_meas_tag_s13),
      .fe_meas_peak_s13   (fe_meas_peak_s13),
      .fe_meas_power_s13  (fe_meas_power_s13),
      .fe_close_sym       (fe_close_sym),
      .fe_close_gain      (fe_close_gain),
      .fe_tail_sym        (fe_tail_sym),
      .fe_tail_gain       (fe_tail_gain),
      .fe_close_taint     (fe_close_taint),
      .fe_close_agc_enable(fe_close_agc_enable),
      .fe_close_agc_manual(fe_close_agc_manual),
      .fe_close_agc_target(fe_close_agc_target),
      .fe_close_agc_hyst  (fe_close_agc_hyst),
      .fe_close_agc_min   (fe_close_agc_min),
      .fe_close_agc_max   (fe_close_agc_max),
      .fe_gain            (fe_gain),
      .fe_sym_valid       (fe_sym_valid),
      .fe_sym_index       (fe_sym_index),
      .fe_sym_gain        (fe_sym_gain),
      .fe_sym_shift0      (fe_sym_shift0),
      .fe_sym_shift1      (fe_sym_shift1),
      .fe_agc_level       (fe_agc_level),
      .fe_decide_change   (fe_decide_change),
      .fe_decide_gain     (fe_decide_gain),
      .fe_sym_busy        (fe_sym_busy)
  );

  assign fe_idle = !fe_issue_s1 && !fe_path_busy && !fe_sym_busy;

endmodule
