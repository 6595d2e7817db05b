// DRX sleep and wake timer

module snp_seq_drx (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        test_en,
    input  wire        cfg_gating,
    input  wire        cfg_drx_enable,
    input  wire [23:0] cfg_drx_sleep_lead,
    input  wire [15:0] cfg_drx_lead_fe,
    input  wire [15:0] cfg_drx_lead_fft,
    input  wire [15:0] cfg_drx_lead_pss,
    input  wire [15:0] cfg_drx_lead_trk,
    input  wire [11:0] cfg_wake_lead,
    input  wire [15:0] seq_timing_d,
    input  wire [63:0] seq_count,
    input  wire        seq_smp_valid,
    input  wire        seq_smp_boundary,
    input  wire        seq_head_valid,
    input  wire [63:0] seq_head_t,
    input  wire        seq_queue_pop,
    input  wire        csr_push_req,
    input  wire        seq_srst_busy,
    input  wire        seq_units_idle,
    input  wire        seq_job_units_idle,
    input  wire        seq_core_idle,
    input  wire        seq_time_settled,
    input  wire        seq_config_open,
    output wire        seq_asleep,
    output wire        seq_drx_drain,
    output wire        seq_drx_hold_fe,
    output wire        seq_drx_hold_pss,
    output wire        seq_drx_hold_trk,
    output wire        seq_drx_open_fft,
    output reg  [31:0] seq_drx_slept,
    input  wire [31:0] seq_nco_inc,
    output wire [ 9:0] seq_smp_skip,
    output wire [31:0] seq_smp_skip_phase
);

  `include "snp_defs.vh"

  localparam [1:0] DRX_AWAKE = 2'd0;
  localparam [1:0] DRX_ASLEEP = 2'd1;
  localparam [1:0] DRX_WAKING = 2'd2;
  localparam [1:0] DRX_DRAIN = 2'd3;

  localparam [SNP_DRX_SETTLE_W-1:0] DRX_SETTLE_CYCLES = 5;
  localparam [SNP_DRX_SLEPT_W-1:0] DRX_SLEPT_MAX = {SNP_DRX_SLEPT_W{1'b1}};

  reg [1:0] drx_state;
  reg [SNP_DRX_SETTLE_W-1:0] drx_settle;

  // Head time pipeline
  reg drx_head_ok_s1;
  reg [64:0] drx_head_time_s1;
  reg [15:0] drx_max_lead_s1;
  reg [63:0] drx_far_count_s1;
  reg drx_head_ok_s2;
  reg [63:0] drx_head_time_s2;
  reg [63:0] drx_wake_time_s2;
  reg [63:0] drx_open_fe_s2;
  reg [63:0] drx_open_fft_s2;
  reg [63:0] drx_open_pss_s2;
  reg [63:0] drx_open_trk_s2;
  reg drx_far_s2;
  reg drx_wake_due;
  reg drx_passed;
  reg drx_far;
  reg drx_due_fe;
  reg drx_due_fft;
  reg drx_due_pss;
  reg drx_due_trk;

  wire [64:0] drx_head_t_ext = {seq_head_t[63], seq_head_t};
  wire [64:0] drx_d_ext = {{49{seq_timing_d[15]}}, seq_timing_d};
  wire [64:0] drx_lead_ext = {53'd0, cfg_wake_lead};
  wire [64:0] drx_head_sum = drx_head_t_ext + drx_d_ext - drx_lead_ext;
  wire [                15:0] drx_max_front = cfg_drx_lead_fe > cfg_drx_lead_fft ?
      cfg_drx_lead_fe : cfg_drx_lead_fft;
  wire [                15:0] drx_max_back = cfg_drx_lead_pss > cfg_drx_lead_trk ?
      cfg_drx_lead_pss : cfg_drx_lead_trk;

  // Subtract a lead from the head time, stopping at zero
  function [63:0] drx_before;
    input [63:0] time_value;
    input [15:0] lead;
    begin
      if (time_value < {48'd0, lead}) begin
        drx_before = 64'd0;
      end else begin
        drx_before = time_value - {48'd0, lead};
      end
    end
  endfunction

  // Clock the head times only while the head, D or a lead can have changed:
  // after a push, pop or soft reset (the settle count), around a boundary
  // and after a register write. The sleep horizon follows the counter.
  wire drx_head_load = csr_push_req || seq_queue_pop || seq_srst_busy ||
      drx_settle != {SNP_DRX_SETTLE_W{1'b0}} || !seq_time_settled || seq_config_open;
  wire drx_far_load = seq_smp_valid || seq_config_open;
  wire drx_slept_load = seq_asleep && seq_smp_valid && seq_drx_slept != DRX_SLEPT_MAX;
  wire drx_head_clk;
  wire drx_far_clk;
  wire drx_slept_clk;

  snp_clk_gate u_gate_head (
      .clk    (clk),
      .en     (drx_head_load),
      .test_en(test_en),
      .gclk   (drx_head_clk)
  );

  snp_clk_gate u_gate_far (
      .clk    (clk),
      .en     (drx_far_load),
      .test_en(test_en),
      .gclk   (drx_far_clk)
  );

  snp_clk_gate u_gate_slept (
      .clk    (clk),
      .en     (drx_slept_load),
      .test_en(test_en),
      .gclk   (drx_slept_clk)
  );

  // Stage 1: head T + D - LEAD, the largest lead and the sleep horizon
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drx_head_ok_s1 <= 1'b0;
    end else begin
      drx_head_ok_s1 <= seq_head_valid;
    end
  end

  always @(posedge drx_head_clk) begin
    drx_head_time_s1 <= drx_head_sum;
    drx_max_lead_s1  <= drx_max_front > drx_max_back ? drx_max_front : drx_max_back;
  end

  always @(posedge drx_far_clk) begin
    drx_far_count_s1 <= seq_count + {40'd0, cfg_drx_sleep_lead};
  end

  // A head time below zero is already due
  wire [63:0] drx_head_time_s1_clamped = drx_head_time_s1[64] ? 64'd0 : drx_head_time_s1[63:0];

  // Stage 2: wake times of the block and of each unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drx_head_ok_s2 <= 1'b0;
      drx_far_s2     <= 1'b0;
    end else begin
      drx_head_ok_s2 <= drx_head_ok_s1;
      drx_far_s2     <= drx_head_time_s1_clamped > drx_far_count_s1;
    end
  end

  always @(posedge drx_head_clk) begin
    drx_head_time_s2 <= drx_head_time_s1_clamped;
    drx_wake_time_s2 <= drx_before(drx_head_time_s1_clamped, drx_max_lead_s1);
    drx_open_fe_s2   <= drx_before(drx_head_time_s1_clamped, cfg_drx_lead_fe);
    drx_open_fft_s2  <= drx_before(drx_head_time_s1_clamped, cfg_drx_lead_fft);
    drx_open_pss_s2  <= drx_before(drx_head_time_s1_clamped, cfg_drx_lead_pss);
    drx_open_trk_s2  <= drx_before(drx_head_time_s1_clamped, cfg_drx_lead_trk);
  end

  // Stage 3: compare with the counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drx_wake_due <= 1'b0;
      drx_passed   <= 1'b0;
      drx_far      <= 1'b1;
      drx_due_fe   <= 1'b0;
      drx_due_fft  <= 1'b0;
      drx_due_pss  <= 1'b0;
      drx_due_trk  <= 1'b0;
    end else begin
      drx_wake_due <= drx_head_ok_s2 && seq_count >= drx_wake_time_s2;
      drx_passed   <= drx_head_ok_s2 && seq_count > drx_head_time_s2;
      drx_far      <= !drx_head_ok_s2 || drx_far_s2;
      drx_due_fe   <= drx_head_ok_s2 && cfg_drx_lead_fe != 16'd0 && seq_count >= drx_open_fe_s2;
      drx_due_fft  <= drx_head_ok_s2 && cfg_drx_lead_fft != 16'd0 && seq_count >= drx_open_fft_s2;
      drx_due_pss  <= drx_head_ok_s2 && cfg_drx_lead_pss != 16'd0 && seq_count >= drx_open_pss_s2;
      drx_due_trk  <= drx_head_ok_s2 && cfg_drx_lead_trk != 16'd0 && seq_count >= drx_open_trk_s2;
    end
  end

  // Hold sleep entry off until a push or a pop has passed the pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drx_settle <= DRX_SETTLE_CYCLES;
    end else if (csr_push_req || seq_queue_pop || seq_srst_busy) begin
      drx_settle <= DRX_SETTLE_CYCLES;
    end else if (drx_settle != {SNP_DRX_SETTLE_W{1'b0}}) begin
      drx_settle <= drx_settle - 1'b1;
    end
  end

  wire drx_allowed = cfg_drx_enable && cfg_gating && !seq_srst_busy;
  // Drain once the last job has left and the job units and snp_trk are idle.
  // A loop update still due waits in snp_seq_track for its boundary commit,
  // which also runs in sleep.
  wire drx_keep = drx_allowed && seq_job_units_idle && seq_core_idle && drx_far && !drx_wake_due;
  wire drx_ready = drx_keep && !csr_push_req && drx_settle == {SNP_DRX_SETTLE_W{1'b0}};
  wire drx_enter = drx_ready && seq_units_idle;
  wire drx_abort = !drx_allowed || csr_push_req;

  // Stop the sample feed, let snp_fe, snp_pss and snp_trk empty, then sleep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drx_state <= DRX_AWAKE;
    end else begin
      case (drx_state)
        DRX_AWAKE: begin
          if (drx_enter) begin
            drx_state <= DRX_ASLEEP;
          end else if (drx_ready) begin
            drx_state <= DRX_DRAIN;
          end
        end
        DRX_DRAIN: begin
          if (!drx_keep || seq_smp_boundary) begin
            drx_state <= DRX_AWAKE;
          end else if (drx_enter) begin
            drx_state <= DRX_ASLEEP;
          end
        end
        DRX_ASLEEP: begin
          // Keep the feed stopped while a push settles, so that the block
          // can fall asleep again without the front end taking a sample
          if (!drx_allowed) begin
            drx_state <= DRX_AWAKE;
          end else if (csr_push_req) begin
            drx_state <= DRX_DRAIN;
          end else if (drx_wake_due) begin
            drx_state <= DRX_WAKING;
          end
        end
        default: begin
          if (drx_abort || seq_queue_pop || !seq_head_valid || drx_passed) begin
            drx_state <= DRX_AWAKE;
          end
        end
      endcase
    end
  end

  wire drx_waking = drx_state == DRX_WAKING;

  assign seq_asleep = drx_state == DRX_ASLEEP;
  // Let a boundary through with its sample, so snp_fe and snp_trk never miss one while awake
  assign seq_drx_drain = drx_state == DRX_DRAIN && !seq_smp_boundary;

  // A unit follows its own lead while the block wakes
  assign seq_drx_hold_fe = seq_asleep || seq_drx_drain || drx_waking && !drx_due_fe;
  assign seq_drx_hold_pss = seq_asleep || seq_drx_drain || drx_waking && !drx_due_pss;
  assign seq_drx_hold_trk = seq_asleep || seq_drx_drain || drx_waking && !drx_due_trk;
  assign seq_drx_open_fft = drx_waking && drx_due_fft;

  // Count samples spent asleep
  always @(posedge drx_slept_clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_drx_slept <= {SNP_DRX_SLEPT_W{1'b0}};
    end else if (drx_slept_load) begin
      seq_drx_slept <= seq_drx_slept + 1'b1;
    end
  end

  // Count the samples snp_fe does not take and sum their NCO increments, so
  // that it can add them to its phase with the next sample it takes. The
  // increment is taken in the cycle after the sample, as snp_fe does.
  localparam integer SEQ_SKIP_W = 10;
  localparam [SEQ_SKIP_W-1:0] SEQ_SKIP_MAX = {SEQ_SKIP_W{1'b1}};

  reg                    seq_skip_s1;
  reg  [ SEQ_SKIP_W-1:0] seq_skip_count;
  reg  [SNP_PHASE_W-1:0] seq_skip_sum;

  wire                   seq_smp_untaken = seq_smp_valid && seq_drx_hold_fe;
  wire                   seq_smp_passed = seq_smp_valid && !seq_drx_hold_fe;
  wire                   seq_skip_load = seq_smp_valid || seq_skip_s1;
  wire                   seq_skip_clk;

  snp_clk_gate u_gate_skip (
      .clk    (clk),
      .en     (seq_skip_load),
      .test_en(test_en),
      .gclk   (seq_skip_clk)
  );

  always @(posedge seq_skip_clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_skip_s1    <= 1'b0;
      seq_skip_count <= {SEQ_SKIP_W{1'b0}};
      seq_skip_sum   <= {SNP_PHASE_W{1'b0}};
    end else begin
      seq_skip_s1 <= seq_smp_untaken;
      if (seq_smp_passed) begin
        seq_skip_count <= {SEQ_SKIP_W{1'b0}};
        seq_skip_sum   <= {SNP_PHASE_W{1'b0}};
      end else begin
        if (seq_smp_untaken && seq_skip_count != SEQ_SKIP_MAX) begin
          seq_skip_count <= seq_skip_count + 1'b1;
        end
        if (seq_skip_s1) begin
          seq_skip_sum <= seq_skip_sum + seq_nco_inc;
        end
      end
    end
  end

  assign seq_smp_skip       = seq_skip_count;
  assign seq_smp_skip_phase = seq_skip_sum;

endmodule
