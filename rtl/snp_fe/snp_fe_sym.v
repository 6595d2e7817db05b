// Front-end symbol measurement

module snp_fe_sym (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        seq_srst,
    input  wire        fe_meas_valid_s13,
    input  wire        fe_meas_ant_s13,
    input  wire [ 5:0] fe_meas_tag_s13,
    input  wire [14:0] fe_meas_peak_s13,
    input  wire [15:0] fe_meas_power_s13,
    input  wire [ 3:0] fe_close_sym,
    input  wire [ 4:0] fe_close_gain,
    input  wire [ 3:0] fe_tail_sym,
    input  wire [ 4:0] fe_tail_gain,
    input  wire        fe_close_taint,
    input  wire        fe_close_agc_enable,
    input  wire [ 4:0] fe_close_agc_manual,
    input  wire [ 5:0] fe_close_agc_target,
    input  wire [ 3:0] fe_close_agc_hyst,
    input  wire [ 4:0] fe_close_agc_min,
    input  wire [ 4:0] fe_close_agc_max,
    input  wire [ 4:0] fe_gain,
    output reg         fe_sym_valid,
    output reg  [ 3:0] fe_sym_index,
    output reg  [ 4:0] fe_sym_gain,
    output reg  [ 3:0] fe_sym_shift0,
    output reg  [ 3:0] fe_sym_shift1,
    output reg  [ 5:0] fe_agc_level,
    output reg         fe_decide_change,
    output reg  [ 4:0] fe_decide_gain,
    output wire        fe_sym_busy
);

  `include "snp_defs.vh"

  localparam integer PEAK_W = 15;
  localparam integer POWER_W = 27;
  localparam integer TAG_FIRST = 0;
  localparam integer TAG_MEASURE = 1;
  localparam integer TAG_LAST = 2;
  localparam integer TAG_TAIL_FIRST = 3;
  localparam integer TAG_TAIL = 4;
  localparam integer TAG_TAIL_LAST = 5;
  localparam [3:0] SHIFT_EMPTY = 4'd15;
  localparam [3:0] SHIFT_TOP = 4'd14;
  localparam integer ERROR_W = 8;

  // Leading one of the peak
  function [3:0] peak_msb;
    input [PEAK_W-1:0] value;
    integer bit_index;
    begin
      peak_msb = 4'd0;
      for (bit_index = 0; bit_index < PEAK_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          peak_msb = bit_index[3:0];
        end
      end
    end
  endfunction

  // FFT input shift from a symbol peak
  function [3:0] peak_shift;
    input [PEAK_W-1:0] value;
    reg [3:0] msb;
    begin
      msb = peak_msb(value);
      if (value == {PEAK_W{1'b0}}) begin
        peak_shift = SHIFT_EMPTY;
      end else if (msb >= SHIFT_TOP) begin
        peak_shift = 4'd0;
      end else begin
        peak_shift = SHIFT_TOP - msb;
      end
    end
  endfunction

  // Level as twice the leading one position plus the bit below it
  function [5:0] power_level;
    input [POWER_W-1:0] value;
    integer bit_index;
    begin
      power_level = 6'd0;
      for (bit_index = 1; bit_index < POWER_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          power_level = {bit_index[4:0], value[bit_index-1]};
        end
      end
    end
  endfunction

  // Accumulate peak and power over the symbol
  reg fe_open;
  reg [PEAK_W-1:0] fe_peak0;
  reg [PEAK_W-1:0] fe_peak1;
  reg [POWER_W-1:0] fe_power;
  wire [POWER_W-1:0] fe_power_base = fe_meas_tag_s13[TAG_FIRST] && !fe_meas_ant_s13 ? {POWER_W{1'b0}} : fe_power;
  wire [POWER_W-1:0] fe_power_sum = fe_power_base + {{(POWER_W - 16) {1'b0}}, fe_meas_power_s13};
  wire [PEAK_W-1:0] fe_peak_old = fe_meas_ant_s13 ? fe_peak1 : fe_peak0;
  wire [PEAK_W-1:0] fe_peak_new = fe_meas_tag_s13[TAG_FIRST] || fe_meas_peak_s13 > fe_peak_old ? fe_meas_peak_s13 : fe_peak_old;
  wire fe_measure = fe_meas_valid_s13 && fe_meas_tag_s13[TAG_MEASURE] && !seq_srst;
  wire fe_close = fe_measure && fe_meas_ant_s13 && fe_meas_tag_s13[TAG_LAST] &&
      (fe_open || fe_meas_tag_s13[TAG_FIRST]);

  // Peaks of a cut symbol over its 548 samples, which overlap the next symbol
  reg fe_tail_open;
  reg [PEAK_W-1:0] fe_tail_peak0;
  reg [PEAK_W-1:0] fe_tail_peak1;
  wire [PEAK_W-1:0] fe_tail_peak_old = fe_meas_ant_s13 ? fe_tail_peak1 : fe_tail_peak0;
  wire [PEAK_W-1:0] fe_tail_peak_new = fe_meas_tag_s13[TAG_TAIL_FIRST] || fe_meas_peak_s13 > fe_tail_peak_old ?
      fe_meas_peak_s13 : fe_tail_peak_old;
  wire fe_tail_measure = fe_meas_valid_s13 && fe_meas_tag_s13[TAG_TAIL] && !seq_srst;
  wire fe_tail_close = fe_tail_measure && fe_meas_ant_s13 && fe_meas_tag_s13[TAG_TAIL_LAST] &&
      (fe_tail_open || fe_meas_tag_s13[TAG_TAIL_FIRST]);

  // Copy the reset for the gated loop state. The open flag holds the loop
  // gates open while the copy is low, so no net of the top reset synchronizer
  // reaches a gate enable. The copy is released one cycle after rst_n, before
  // any measurement can load.
  (* keep = 1 *) reg fe_sym_open;
  (* keep = 1 *) reg fe_sym_rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_sym_open  <= 1'b1;
      fe_sym_rst_n <= 1'b0;
    end else begin
      fe_sym_open  <= 1'b0;
      fe_sym_rst_n <= 1'b1;
    end
  end

  // Measurement and record gates
  wire fe_power_load = fe_measure || fe_tail_measure || fe_sym_open;
  wire fe_power_clk;
  wire fe_record_clk;

  snp_clk_gate u_gate_power (
      .clk    (clk),
      .en     (fe_power_load),
      .test_en(test_en),
      .gclk   (fe_power_clk)
  );

  snp_clk_gate u_gate_record (
      .clk    (clk),
      .en     (fe_close || fe_tail_close),
      .test_en(test_en),
      .gclk   (fe_record_clk)
  );

  always @(posedge fe_power_clk or negedge fe_sym_rst_n) begin
    if (!fe_sym_rst_n) begin
      fe_power <= {POWER_W{1'b0}};
    end else begin
      fe_power <= fe_power_sum;
    end
  end

  always @(posedge fe_power_clk or negedge fe_sym_rst_n) begin
    if (!fe_sym_rst_n) begin
      fe_peak0 <= {PEAK_W{1'b0}};
      fe_peak1 <= {PEAK_W{1'b0}};
    end else if (fe_measure) begin
      if (fe_meas_ant_s13) begin
        fe_peak1 <= fe_peak_new;
      end else begin
        fe_peak0 <= fe_peak_new;
      end
    end
  end

  always @(posedge fe_power_clk or negedge fe_sym_rst_n) begin
    if (!fe_sym_rst_n) begin
      fe_tail_peak0 <= {PEAK_W{1'b0}};
      fe_tail_peak1 <= {PEAK_W{1'b0}};
    end else if (fe_tail_measure) begin
      if (fe_meas_ant_s13) begin
        fe_tail_peak1 <= fe_tail_peak_new;
      end else begin
        fe_tail_peak0 <= fe_tail_peak_new;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_open <= 1'b0;
    end else if (seq_srst) begin
      fe_open <= 1'b0;
    end else if (fe_measure) begin
      if (fe_meas_tag_s13[TAG_FIRST]) begin
        fe_open <= 1'b1;
      end else if (fe_close) begin
        fe_open <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_tail_open <= 1'b0;
    end else if (seq_srst) begin
      fe_tail_open <= 1'b0;
    end else if (fe_tail_measure) begin
      if (fe_meas_tag_s13[TAG_TAIL_FIRST]) begin
        fe_tail_open <= 1'b1;
      end else if (fe_tail_close) begin
        fe_tail_open <= 1'b0;
      end
    end
  end

  // Close the symbol
  reg               fe_close_c1;
  reg               fe_tail_c1;
  reg [ PEAK_W-1:0] fe_peak0_c1;
  reg [ PEAK_W-1:0] fe_peak1_c1;
  reg [POWER_W-1:0] fe_power_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_close_c1 <= 1'b0;
      fe_tail_c1  <= 1'b0;
    end else begin
      fe_close_c1 <= fe_close;
      fe_tail_c1  <= fe_tail_close && !fe_close;
    end
  end

  always @(posedge fe_record_clk) begin
    fe_peak0_c1 <= fe_close ? fe_peak0 : fe_tail_peak0;
    fe_peak1_c1 <= fe_close ? fe_peak_new : fe_tail_peak_new;
    fe_power_c1 <= fe_power_sum;
  end

  // Report the symbol record and level
  reg fe_decide_c2;
  reg [5:0] fe_level_c2;
  reg fe_decide_c3;
  reg fe_outside_c3;
  reg signed [ERROR_W-1:0] fe_target_c3;

  // Load the record and the decision through one gate, open from the close to the decision
  wire fe_report_load = fe_close_c1 || fe_tail_c1 || fe_decide_c2 || fe_decide_c3 || fe_sym_open;
  wire fe_report_clk;

  snp_clk_gate u_gate_report (
      .clk    (clk),
      .en     (fe_report_load),
      .test_en(test_en),
      .gclk   (fe_report_clk)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_sym_valid <= 1'b0;
      fe_decide_c2 <= 1'b0;
    end else begin
      fe_sym_valid <= (fe_close_c1 || fe_tail_c1) && !seq_srst;
      fe_decide_c2 <= fe_close_c1 && !seq_srst;
    end
  end

  always @(posedge fe_report_clk or negedge fe_sym_rst_n) begin
    if (!fe_sym_rst_n) begin
      fe_sym_index  <= 4'd0;
      fe_sym_gain   <= 5'd0;
      fe_sym_shift0 <= 4'd0;
      fe_sym_shift1 <= 4'd0;
      fe_agc_level  <= 6'd0;
      fe_level_c2   <= 6'd0;
    end else if (fe_close_c1) begin
      fe_sym_index  <= fe_close_sym;
      fe_sym_gain   <= fe_close_gain;
      fe_sym_shift0 <= peak_shift(fe_peak0_c1);
      fe_sym_shift1 <= peak_shift(fe_peak1_c1);
      fe_agc_level  <= power_level(fe_power_c1);
      fe_level_c2   <= power_level(fe_power_c1);
    end else if (fe_tail_c1) begin
      fe_sym_index  <= fe_tail_sym;
      fe_sym_gain   <= fe_tail_gain;
      fe_sym_shift0 <= peak_shift(fe_peak0_c1);
      fe_sym_shift1 <= peak_shift(fe_peak1_c1);
    end
  end

  // Compare the level with the target
  wire signed [ERROR_W-1:0] fe_error_c2 = $signed(
      {2'b00, fe_close_agc_target}
  ) - $signed(
      {2'b00, fe_level_c2}
  );
  wire [ERROR_W-1:0] fe_error_abs_c2 = fe_error_c2[ERROR_W-1] ? -fe_error_c2 : fe_error_c2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_decide_c3 <= 1'b0;
    end else begin
      fe_decide_c3 <= fe_decide_c2 && !seq_srst;
    end
  end

  always @(posedge fe_report_clk or negedge fe_sym_rst_n) begin
    if (!fe_sym_rst_n) begin
      fe_outside_c3 <= 1'b0;
      fe_target_c3  <= {ERROR_W{1'b0}};
    end else if (fe_decide_c2) begin
      fe_outside_c3 <= fe_error_abs_c2 > {4'd0, fe_close_agc_hyst};
      fe_target_c3  <= $signed({3'b000, fe_gain}) + fe_error_c2;
    end
  end

  // Clamp the new gain and request the change
  wire signed [ERROR_W-1:0] fe_min_c3 = $signed({3'b000, fe_close_agc_min});
  wire signed [ERROR_W-1:0] fe_max_c3 = $signed({3'b000, fe_close_agc_max});
  wire signed [ERROR_W-1:0] fe_clamped_c3 = fe_target_c3 < fe_min_c3 ? fe_min_c3 : (fe_target_c3 > fe_max_c3 ? fe_max_c3 : fe_target_c3);
  wire [4:0] fe_new_gain_c3 = fe_close_agc_enable ? fe_clamped_c3[4:0] : fe_close_agc_manual;
  wire fe_change_c3 = !fe_close_taint && (fe_outside_c3 || !fe_close_agc_enable) && fe_new_gain_c3 != fe_gain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_decide_change <= 1'b0;
    end else begin
      fe_decide_change <= fe_decide_c3 && !seq_srst && fe_change_c3;
    end
  end

  always @(posedge fe_report_clk or negedge fe_sym_rst_n) begin
    if (!fe_sym_rst_n) begin
      fe_decide_gain <= 5'd0;
    end else if (fe_decide_c3) begin
      fe_decide_gain <= fe_new_gain_c3;
    end
  end

  assign fe_sym_busy = fe_close_c1 | fe_tail_c1 | fe_decide_c2 | fe_decide_c3 | fe_decide_change;

endmodule
