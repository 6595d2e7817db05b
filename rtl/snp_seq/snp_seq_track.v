// Sequencer tracking loops and drift

module snp_seq_track (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        csr_enable,
    input  wire        seq_smp_valid,
    input  wire        seq_smp_boundary,
    input  wire        seq_smp_window,
    input  wire [ 3:0] seq_window_sym,
    input  wire [ 3:0] seq_ramp_sym,
    input  wire        seq_slot_starting,
    input  wire        seq_slot_starting_pdsch,
    input  wire [31:0] cfg_nco_inc,
    input  wire        seq_nco_hold,
    input  wire [15:0] cfg_timing_d,
    input  wire [ 1:0] cfg_ds_class,
    input  wire        cfg_trk_freq,
    input  wire        cfg_trk_sco,
    input  wire        cfg_trk_timing,
    input  wire        cfg_trk_ds_class,
    input  wire        csr_trk_clear,
    input  wire        trk_meas_valid,
    input  wire [13:0] trk_meas_slot,
    input  wire        trk_meas_freq,
    input  wire        trk_meas_sco,
    input  wire        trk_meas_timing,
    input  wire [31:0] trk_freq,
    input  wire [31:0] trk_sco,
    input  wire [ 7:0] trk_timing_step,
    input  wire [ 1:0] trk_ds_class,
    output wire [13:0] seq_slot_count,
    output reg  [31:0] seq_nco_inc,
    output reg  [15:0] seq_timing_d,
    output wire [ 1:0] seq_ds_class,
    output wire [31:0] seq_trk_freq,
    output wire [31:0] seq_trk_sco,
    output wire [15:0] seq_trk_g,
    output reg         seq_meas_missing,
    output wire [21:0] seq_ramp_delay
);

  `include "snp_defs.vh"
  `include "snp_grid_map.vh"

  localparam integer FRAC_W = 32;
  localparam integer ACC_W = 48;

  // Slot count of the slot that starts at the next boundary
  reg [SNP_SLOT_COUNT_W-1:0] seq_slot_next;

  // Loop state
  reg [                31:0] seq_freq_q;
  reg [                31:0] seq_rate_q;
  reg [                15:0] seq_g_q;
  reg [                 1:0] seq_ds_q;
  reg                        seq_ds_valid;
  reg [           ACC_W-1:0] seq_drift_acc;
  reg                        seq_clear_pending;

  // Held measurement
  reg                        seq_meas_held;
  reg [SNP_SLOT_COUNT_W-1:0] seq_meas_slot_q;
  reg [                 2:0] seq_meas_present_q;
  reg [                31:0] seq_meas_freq_q;
  reg [                31:0] seq_meas_rate_q;
  reg [                 7:0] seq_meas_step_q;
  reg [                 1:0] seq_meas_ds_q;

  // Which loops expect a measurement of each of the last two slots
  reg [                 1:0] seq_expect_freq;
  reg [                 1:0] seq_expect_pdsch;

  assign seq_slot_count = seq_slot_next;
  wire [SNP_SLOT_COUNT_W-1:0] seq_due_slot = seq_slot_next - {{(SNP_SLOT_COUNT_W - 2) {1'b0}}, 2'd2};

  // Count slots at their boundaries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_slot_next <= {SNP_SLOT_COUNT_W{1'b0}};
    end else if (seq_smp_boundary) begin
      seq_slot_next <= seq_slot_next + {{(SNP_SLOT_COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Hold the newest measurement until its boundary
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_meas_held      <= 1'b0;
      seq_meas_slot_q    <= {SNP_SLOT_COUNT_W{1'b0}};
      seq_meas_present_q <= 3'd0;
      seq_meas_freq_q    <= 32'd0;
      seq_meas_rate_q    <= 32'd0;
      seq_meas_step_q    <= 8'd0;
      seq_meas_ds_q      <= 2'd0;
    end else if (trk_meas_valid) begin
      seq_meas_held      <= 1'b1;
      seq_meas_slot_q    <= trk_meas_slot;
      seq_meas_present_q <= {trk_meas_timing, trk_meas_sco, trk_meas_freq};
      seq_meas_freq_q    <= trk_freq;
      seq_meas_rate_q    <= trk_sco;
      seq_meas_step_q    <= trk_timing_step;
      seq_meas_ds_q      <= trk_ds_class;
    end else if (seq_smp_boundary) begin
      seq_meas_held <= 1'b0;
    end
  end

  // Only a held measurement counts, so one that arrives in the boundary cycle
  // is held for the next boundary
  wire seq_have = seq_meas_held;
  wire [SNP_SLOT_COUNT_W-1:0] seq_have_slot = seq_meas_slot_q;
  wire [2:0] seq_have_present = seq_meas_present_q;
  wire [31:0] seq_have_freq = seq_meas_freq_q;
  wire [31:0] seq_have_rate = seq_meas_rate_q;
  wire [7:0] seq_have_step = seq_meas_step_q;
  wire [1:0] seq_have_ds = seq_meas_ds_q;

  // The boundary that starts slot m applies the measurement of slot m - 2
  wire seq_match = seq_have && seq_have_slot == seq_due_slot;
  wire seq_got_freq = seq_match && seq_have_present[0];
  wire seq_got_sco = seq_match && seq_have_present[1];
  wire seq_got_timing = seq_match && seq_have_present[2];
  wire seq_apply_freq = seq_smp_boundary && cfg_trk_freq && seq_got_freq;
  wire seq_apply_sco = seq_smp_boundary && cfg_trk_sco && seq_got_sco;
  wire seq_apply_timing = seq_smp_boundary && cfg_trk_timing && seq_got_timing;
  wire seq_apply_ds = seq_smp_boundary && cfg_trk_ds_class && seq_got_timing;

  // A loop misses its measurement only for a slot that feeds it: any
  // transformed slot for the frequency loop, a slot with a PDSCH job for the
  // sample-clock, timing and delay-spread loops
  wire seq_miss = seq_smp_boundary && (
      cfg_trk_freq && seq_expect_freq[1] && !seq_got_freq ||
      cfg_trk_sco && seq_expect_pdsch[1] && !seq_got_sco ||
      (cfg_trk_timing || cfg_trk_ds_class) && seq_expect_pdsch[1] && !seq_got_timing);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_expect_freq  <= 2'd0;
      seq_expect_pdsch <= 2'd0;
      seq_meas_missing <= 1'b0;
    end else begin
      seq_meas_missing <= seq_miss;
      if (!csr_enable) begin
        seq_expect_freq  <= 2'd0;
        seq_expect_pdsch <= 2'd0;
      end else if (seq_smp_boundary) begin
        seq_expect_freq  <= {seq_expect_freq[0], seq_slot_starting};
        seq_expect_pdsch <= {seq_expect_pdsch[0], seq_slot_starting && seq_slot_starting_pdsch};
      end
    end
  end

  // Drift: add the rate every accepted sample, move whole samples into G at boundaries
  wire [ACC_W-1:0] seq_rate_ext = {{(ACC_W - 32) {seq_rate_q[31]}}, seq_rate_q};
  wire [ACC_W-1:0] seq_acc_sum = seq_drift_acc + (seq_smp_valid && csr_enable ? seq_rate_ext : {ACC_W{1'b0}});
  wire [15:0] seq_drift_move = seq_acc_sum[ACC_W-1:FRAC_W];
  wire [15:0] seq_step_ext = {{8{seq_have_step[7]}}, seq_have_step};
  wire seq_clear_now = seq_clear_pending && (seq_smp_boundary || !csr_enable);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_freq_q        <= 32'd0;
      seq_rate_q        <= 32'd0;
      seq_g_q           <= 16'd0;
      seq_ds_q          <= 2'd0;
      seq_ds_valid      <= 1'b0;
      seq_drift_acc     <= {ACC_W{1'b0}};
      seq_clear_pending <= 1'b0;
    end else begin
      if (csr_trk_clear) begin
        seq_clear_pending <= 1'b1;
      end else if (seq_clear_now) begin
        seq_clear_pending <= 1'b0;
      end

      // A clear waits for the next boundary, so that D and the NCO still change only there
      if (seq_clear_now) begin
        seq_freq_q    <= 32'd0;
        seq_rate_q    <= 32'd0;
        seq_g_q       <= 16'd0;
        seq_ds_valid  <= 1'b0;
        seq_drift_acc <= {ACC_W{1'b0}};
      end else if (seq_smp_boundary) begin
        if (seq_apply_freq) begin
          seq_freq_q <= seq_have_freq;
        end
        if (seq_apply_sco) begin
          seq_rate_q <= seq_have_rate;
        end
        if (seq_apply_ds) begin
          seq_ds_q     <= seq_have_ds;
          seq_ds_valid <= 1'b1;
        end
        seq_g_q <= seq_g_q + seq_drift_move + (seq_apply_timing ? seq_step_ext : 16'd0);
        seq_drift_acc <= {{(ACC_W - FRAC_W) {1'b0}}, seq_acc_sum[FRAC_W-1:0]};
      end else begin
        seq_drift_acc <= seq_acc_sum;
      end
    end
  end

  // Offset after this cycle's update
  wire [31:0] seq_freq_next = seq_clear_now ? 32'd0 : seq_apply_freq ? seq_have_freq : seq_freq_q;

  // Keep the increment through the boundaries that a search burst spans,
  // deciding only at boundaries so that it never changes inside a slot
  reg seq_nco_frozen;
  wire seq_nco_keep = seq_smp_boundary ? seq_nco_hold : seq_nco_frozen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_nco_frozen <= 1'b0;
    end else if (seq_smp_boundary) begin
      seq_nco_frozen <= seq_nco_hold;
    end
  end

  // Active values. The NCO sum takes the offset committed in the boundary
  // cycle, because snp_fe makes the step out of the boundary sample in the
  // next cycle. snp_csr presents NCO_INC as it stands after this edge.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_nco_inc  <= 32'd0;
      seq_timing_d <= 16'd0;
    end else begin
      if (!seq_nco_keep) begin
        seq_nco_inc <= cfg_nco_inc + seq_freq_next;
      end
      seq_timing_d <= cfg_timing_d + seq_g_q;
    end
  end

  // Drift at the first sample of each FFT window, for the grid's delay ramp.
  // The last two are kept, because the next window can open before the
  // symbol record that requests the previous one.
  localparam integer RAMP_W = SNP_GRID_RAMP_W;
  localparam integer RAMP_SHIFT = FRAC_W - SNP_GRID_RAMP_FRAC;
  localparam integer ROUND_W = ACC_W - RAMP_SHIFT;
  localparam [ACC_W-1:0] RAMP_HALF = {{(ACC_W - 1) {1'b0}}, 1'b1} << (RAMP_SHIFT - 1);
  localparam [3:0] RAMP_NONE = 4'd15;

  // The move of the last boundary places only the next slot, so the ramp of
  // this slot's windows adds it back and is not wrapped
  reg [15:0] seq_move_last;
  wire [ACC_W-1:0] seq_acc_unmoved = seq_acc_sum + {seq_move_last, {FRAC_W{1'b0}}};
  wire [ACC_W-1:0] seq_acc_half = seq_acc_unmoved + RAMP_HALF;
  wire signed [ROUND_W-1:0] seq_acc_round = seq_acc_half[ACC_W-1:RAMP_SHIFT];
  wire signed [ROUND_W-1:0] seq_ramp_max = {{(ROUND_W - RAMP_W + 1) {1'b0}}, {(RAMP_W - 1) {1'b1}}};
  wire signed [ROUND_W-1:0] seq_ramp_min = -seq_ramp_max - {{(ROUND_W - 1) {1'b0}}, 1'b1};
  wire [RAMP_W-1:0] seq_ramp_sat = seq_acc_round > seq_ramp_max ? seq_ramp_max[RAMP_W-1:0] :
      seq_acc_round < seq_ramp_min ? seq_ramp_min[RAMP_W-1:0] : seq_acc_round[RAMP_W-1:0];

  reg [RAMP_W-1:0] seq_ramp_new;
  reg [RAMP_W-1:0] seq_ramp_old;
  reg [3:0] seq_ramp_new_sym;
  reg [3:0] seq_ramp_old_sym;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_move_last <= 16'd0;
    end else if (seq_clear_now) begin
      seq_move_last <= 16'd0;
    end else if (seq_smp_boundary) begin
      seq_move_last <= seq_drift_move;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ramp_new_sym <= RAMP_NONE;
      seq_ramp_old_sym <= RAMP_NONE;
    end else if (seq_smp_window) begin
      seq_ramp_new_sym <= seq_window_sym;
      seq_ramp_old_sym <= seq_ramp_new_sym;
    end
  end

  always @(posedge clk) begin
    if (seq_smp_window) begin
      seq_ramp_new <= seq_ramp_sat;
      seq_ramp_old <= seq_ramp_new;
    end
  end

  // Ramp of a requested symbol, zero for a window that was not reached
  assign seq_ramp_delay = seq_ramp_sym == seq_ramp_new_sym ? seq_ramp_new :
      seq_ramp_sym == seq_ramp_old_sym ? seq_ramp_old : {RAMP_W{1'b0}};

  assign seq_ds_class = cfg_trk_ds_class && seq_ds_valid ? seq_ds_q : cfg_ds_class;
  assign seq_trk_freq = seq_freq_q;
  assign seq_trk_sco = seq_rate_q;
  assign seq_trk_g = seq_g_q;

endmodule
