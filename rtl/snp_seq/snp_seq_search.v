// Sequencer cell search

module snp_seq_search (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_smp_valid,
    seq_count,
    seq_smp_index,
    seq_smp_sym_start,
    seq_smp_sym,
    seq_smp_sym_len,
    cfg_window_adv,
    cfg_search_bursts,
    cfg_search_period,
    seq_nco_inc,
    seq_search_go,
    seq_search_go_ctx,
    seq_search_go_start,
    seq_search_go_bank,
    fe_sym_valid,
    fe_sym_index,
    fe_sym_gain,
    fe_sym_shift0,
    fe_sym_shift1,
    pss_period_done,
    pss_cand_valid,
    pss_cand_timing,
    pss_cand_root,
    pss_cand_cfo,
    pss_cand_gen,
    pss_best,
    sss_cand_done,
    sss_cand_done_cand,
    sss_lead,
    sss_job_done,
    sss_job_done_ctx,
    fft_done_valid,
    fft_done_search,
    fft_done_bank,
    fft_done_sym,
    grid_search_written,
    seq_req_room,
    seq_search_active,
    seq_search_bank,
    seq_search_sss_take,
    seq_search_run,
    seq_search_burst,
    seq_search_burst_num,
    seq_search_end,
    seq_cand_lock,
    seq_sss_start,
    seq_sss_cand,
    seq_sss_gen,
    seq_sss_root,
    seq_sss_bank,
    seq_sss_slot,
    seq_sss_timing,
    seq_sss_cfo,
    seq_sss_adv,
    seq_nco_hold,
    seq_gain_hold,
    seq_search_status,
    seq_search_req_push,
    seq_search_req_start,
    seq_search_req_late,
    seq_search_req_sym,
    seq_search_req_gain,
    seq_search_req_shift0,
    seq_search_req_shift1,
    seq_search_rot_inc,
    seq_search_release,
    seq_search_done,
    seq_search_ctx
);

  `include "snp_defs.vh"
  `include "snp_seq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_smp_valid;
  input wire [SNP_COUNT_W-1:0] seq_count;
  input wire [SNP_INDEX_W-1:0] seq_smp_index;
  input wire seq_smp_sym_start;
  input wire [SNP_SYM_W-1:0] seq_smp_sym;
  input wire [9:0] seq_smp_sym_len;
  input wire [SNP_ADV_W-1:0] cfg_window_adv;
  input wire [3:0] cfg_search_bursts;
  input wire [20:0] cfg_search_period;
  input wire [SNP_PHASE_W-1:0] seq_nco_inc;
  input wire seq_search_go;
  input wire [2:0] seq_search_go_ctx;
  input wire [SNP_COUNT_W-1:0] seq_search_go_start;
  input wire seq_search_go_bank;
  input wire fe_sym_valid;
  input wire [SNP_SYM_W-1:0] fe_sym_index;
  input wire [SNP_GAIN_W-1:0] fe_sym_gain;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift0;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift1;
  input wire pss_period_done;
  input wire [SNP_CAND_VALID_BUS_W-1:0] pss_cand_valid;
  input wire [SNP_CAND_TIMING_BUS_W-1:0] pss_cand_timing;
  input wire [SNP_CAND_ROOT_BUS_W-1:0] pss_cand_root;
  input wire [SNP_CAND_CFO_BUS_W-1:0] pss_cand_cfo;
  input wire [SNP_CAND_GEN_BUS_W-1:0] pss_cand_gen;
  input wire [SNP_CAND_W-1:0] pss_best;
  input wire sss_cand_done;
  input wire [SNP_CAND_W-1:0] sss_cand_done_cand;
  input wire sss_lead;
  input wire sss_job_done;
  input wire [2:0] sss_job_done_ctx;
  input wire fft_done_valid;
  input wire fft_done_search;
  input wire fft_done_bank;
  input wire [SNP_SEARCH_SLOT_W-1:0] fft_done_sym;
  input wire [SNP_SEARCH_WRITTEN_W-1:0] grid_search_written;
  input wire seq_req_room;
  output wire seq_search_active;
  output reg seq_search_bank;
  output wire seq_search_sss_take;
  output reg seq_search_run;
  output wire seq_search_burst;
  output wire [3:0] seq_search_burst_num;
  output reg seq_search_end;
  output wire [SNP_CANDIDATES-1:0] seq_cand_lock;
  output reg seq_sss_start;
  output reg [SNP_CAND_W-1:0] seq_sss_cand;
  output reg [SNP_GEN_W-1:0] seq_sss_gen;
  output reg [1:0] seq_sss_root;
  output reg seq_sss_bank;
  output reg [SNP_SEARCH_SLOT_W-1:0] seq_sss_slot;
  output reg [SNP_INDEX_W-1:0] seq_sss_timing;
  output reg [SNP_CFO_W-1:0] seq_sss_cfo;
  output reg [SNP_ADV_W-1:0] seq_sss_adv;
  output wire seq_nco_hold;
  output wire seq_gain_hold;
  output wire [SNP_SEARCH_STATUS_W-1:0] seq_search_status;
  output wire seq_search_req_push;
  output wire [15:0] seq_search_req_start;
  output wire seq_search_req_late;
  output wire [SNP_SEARCH_SLOT_W-1:0] seq_search_req_sym;
  output wire [SNP_GAIN_W-1:0] seq_search_req_gain;
  output wire [SNP_SHIFT_W-1:0] seq_search_req_shift0;
  output wire [SNP_SHIFT_W-1:0] seq_search_req_shift1;
  output wire [SNP_CAND_ROT_BUS_W-1:0] seq_search_rot_inc;
  output reg seq_search_release;
  output reg seq_search_done;
  output reg [2:0] seq_search_ctx;

  localparam [2:0] SEARCH_IDLE = 3'd0;
  localparam [2:0] SEARCH_FIRST = 3'd1;
  localparam [2:0] SEARCH_RUN = 3'd2;
  localparam [2:0] SEARCH_END = 3'd3;
  localparam [2:0] SEARCH_RELEASE = 3'd4;
  localparam [2:0] SEARCH_DONE = 3'd5;

  localparam integer CANDS = SNP_CANDIDATES;
  localparam [3:0] BURSTS_MAX = 4'd15;
  localparam [SNP_INDEX_W-1:0] HOLD_LEAD = SNP_SEARCH_HOLD_LEAD;
  localparam [SNP_INDEX_W-1:0] GAIN_HOLD_LEAD = SNP_SEARCH_HOLD_LEAD + SNP_GAIN_DRIVE_LEAD;
  localparam [SNP_INDEX_W-1:0] BURST_SPAN = SNP_SSB_SPACING * (SNP_SSB_SYMBOLS - 1) + SNP_FFT_N - 1;

  reg [2:0] seq_search_state;
  reg [SNP_COUNT_W-1:0] seq_burst_next;
  reg [3:0] seq_burst_count;
  reg [3:0] seq_period_now;
  reg [SNP_INDEX_W-1:0] seq_burst_base;
  reg seq_take_pending;
  reg [CANDS-1:0] seq_tab_valid;
  reg seq_period_done_q;
  reg seq_hold_valid;
  reg [SNP_INDEX_W-1:0] seq_hold_until;
  reg seq_sss_answered;

  integer start;
  integer reach;

  wire seq_srch_running = seq_search_state == SEARCH_FIRST || seq_search_state == SEARCH_RUN;
  wire seq_search_idle = seq_search_state == SEARCH_IDLE;
  wire [SNP_COUNT_W-1:0] seq_period_step = {{(SNP_COUNT_W - 21) {1'b0}}, cfg_search_period};

  // Markers 1 to LAST take a burst: LAST is BURSTS - 1, at least 1
  wire [3:0] seq_last_marker = cfg_search_bursts > 4'd2 ? cfg_search_bursts - 4'd1 : 4'd1;

  // Mark the sample that starts the next period, one cycle before it arrives
  reg seq_burst_due;
  wire seq_burst_hit = seq_srch_running && seq_smp_valid && seq_burst_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_burst_due <= 1'b0;
    end else begin
      seq_burst_due <= seq_count == seq_burst_next;
    end
  end

  // Act on the final table one cycle after it, when the registered copy holds it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_period_done_q <= 1'b0;
      seq_tab_valid     <= {CANDS{1'b0}};
    end else begin
      seq_period_done_q <= pss_period_done;
      seq_tab_valid     <= pss_cand_valid;
    end
  end

  // Take the table of a marker that starts a burst
  wire seq_take = seq_srch_running && seq_period_done_q && seq_take_pending &&
      seq_tab_valid != {CANDS{1'b0}} && !seq_srst;
  wire seq_marker_takes = seq_burst_count >= 4'd1 && seq_burst_count <= seq_last_marker;

  // Candidates, their windows and requests
  wire [CANDS-1:0] seq_load;
  wire [SNP_CAND_INDEX_BUS_W-1:0] seq_load_first;
  wire [CANDS-1:0] seq_cand_work;
  wire [CANDS-1:0] seq_cand_reading;
  wire [CANDS-1:0] seq_cand_busy;
  wire [SNP_CAND_GEN_BUS_W-1:0] seq_cand_gen;
  wire [SNP_CAND_ROOT_BUS_W-1:0] seq_cand_root;
  wire [SNP_CAND_CFO_BUS_W-1:0] seq_cand_cfo;
  wire [SNP_CAND_INDEX_BUS_W-1:0] seq_cand_time;
  wire [CANDS*SNP_ADV_W-1:0] seq_cand_adv;
  wire [CANDS-1:0] seq_cand_written;
  wire [CANDS-1:0] seq_cand_kept;
  wire [SNP_SEARCH_OUTSTANDING_W-1:0] seq_outstanding;
  reg [SNP_CAND_W-1:0] seq_start_cand;
  reg seq_start_valid;
  wire seq_start_fire = seq_start_valid && !seq_sss_start && !seq_srst;

  snp_seq_search_cand u_cand (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .seq_srst          (seq_srst),
      .seq_search_idle   (seq_search_idle),
      .seq_take          (seq_take),
      .seq_take_base     (seq_burst_base),
      .seq_take_nco      (seq_nco_inc),
      .cfg_window_adv    (cfg_window_adv),
      .pss_cand_valid    (seq_tab_valid),
      .pss_cand_timing   (pss_cand_timing),
      .pss_cand_root     (pss_cand_root),
      .pss_cand_cfo      (pss_cand_cfo),
      .pss_cand_gen      (pss_cand_gen),
      .seq_start_fire    (seq_start_fire),
      .seq_start_cand    (seq_start_cand),
      .sss_cand_done     (sss_cand_done),
      .sss_cand_done_cand(sss_cand_done_cand),
      .seq_load          (seq_load),
      .seq_load_first    (seq_load_first),
      .seq_cand_work     (seq_cand_work),
      .seq_cand_reading  (seq_cand_reading),
      .seq_cand_busy     (seq_cand_busy),
      .seq_cand_gen      (seq_cand_gen),
      .seq_cand_root     (seq_cand_root),
      .seq_cand_cfo      (seq_cand_cfo),
      .seq_cand_time     (seq_cand_time),
      .seq_cand_rot_inc  (seq_search_rot_inc),
      .seq_cand_adv      (seq_cand_adv),
      .seq_cand_kept     (seq_cand_kept)
  );

  snp_seq_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .test_en              (test_en),
      .seq_srst             (seq_srst),
      .seq_search_idle      (seq_search_idle),
      .seq_search_bank      (seq_search_bank),
      .seq_count            (seq_count[SNP_INDEX_W-1:0]),
      .seq_smp_index        (seq_smp_index),
      .seq_smp_sym_start    (seq_smp_sym_start),
      .seq_smp_sym          (seq_smp_sym),
      .seq_smp_sym_len      (seq_smp_sym_len),
      .fe_sym_valid         (fe_sym_valid),
      .fe_sym_index         (fe_sym_index),
      .fe_sym_gain          (fe_sym_gain),
      .fe_sym_shift0        (fe_sym_shift0),
      .fe_sym_shift1        (fe_sym_shift1),
      .seq_load             (seq_load),
      .seq_load_first       (seq_load_first),
      .seq_cand_reading     (seq_cand_reading),
      .seq_req_room         (seq_req_room),
      .fft_done_valid       (fft_done_valid),
      .fft_done_search      (fft_done_search),
      .fft_done_bank        (fft_done_bank),
      .fft_done_sym         (fft_done_sym),
      .grid_search_written  (grid_search_written),
      .seq_cand_written     (seq_cand_written),
      .seq_outstanding      (seq_outstanding),
      .seq_search_req_push  (seq_search_req_push),
      .seq_search_req_start (seq_search_req_start),
      .seq_search_req_late  (seq_search_req_late),
      .seq_search_req_sym   (seq_search_req_sym),
      .seq_search_req_gain  (seq_search_req_gain),
      .seq_search_req_shift0(seq_search_req_shift0),
      .seq_search_req_shift1(seq_search_req_shift1)
  );

  // Start snp_sss on the lowest candidate whose four slots are written
  wire [CANDS-1:0] seq_start_ready = seq_cand_work & ~seq_cand_reading & seq_cand_written;

  always @(*) begin
    seq_start_cand  = {SNP_CAND_W{1'b0}};
    seq_start_valid = 1'b0;
    for (start = CANDS - 1; start >= 0; start = start - 1) begin
      if (seq_start_ready[start]) begin
        seq_start_cand  = start[SNP_CAND_W-1:0];
        seq_start_valid = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sss_start  <= 1'b0;
      seq_sss_cand   <= {SNP_CAND_W{1'b0}};
      seq_sss_gen    <= {SNP_GEN_W{1'b0}};
      seq_sss_root   <= 2'd0;
      seq_sss_bank   <= 1'b0;
      seq_sss_slot   <= {SNP_SEARCH_SLOT_W{1'b0}};
      seq_sss_timing <= {SNP_INDEX_W{1'b0}};
      seq_sss_cfo    <= {SNP_CFO_W{1'b0}};
      seq_sss_adv    <= {SNP_ADV_W{1'b0}};
    end else begin
      seq_sss_start <= seq_start_fire;
      if (seq_start_fire) begin
        seq_sss_cand   <= seq_start_cand;
        seq_sss_gen    <= seq_cand_gen[SNP_GEN_W*seq_start_cand+:SNP_GEN_W];
        seq_sss_root   <= seq_cand_root[2*seq_start_cand+:2];
        seq_sss_bank   <= seq_search_bank;
        seq_sss_slot   <= {seq_start_cand, {(SNP_SEARCH_SLOT_W - SNP_CAND_W) {1'b0}}};
        seq_sss_timing <= seq_cand_time[SNP_INDEX_W*seq_start_cand+:SNP_INDEX_W];
        seq_sss_cfo    <= seq_cand_cfo[SNP_CFO_W*seq_start_cand+:SNP_CFO_W];
        seq_sss_adv    <= seq_cand_adv[SNP_ADV_W*seq_start_cand+:SNP_ADV_W];
      end
    end
  end

  // Last sample of the bursts of a take, the latest of the candidates it keeps
  reg [SNP_CAND_TIMING_W-1:0] seq_reach_timing;

  always @(*) begin
    seq_reach_timing = {SNP_CAND_TIMING_W{1'b0}};
    for (reach = 0; reach < CANDS; reach = reach + 1) begin
      if (seq_cand_kept[reach] &&
          pss_cand_timing[SNP_CAND_TIMING_W*reach+:SNP_CAND_TIMING_W] > seq_reach_timing) begin
        seq_reach_timing = pss_cand_timing[SNP_CAND_TIMING_W*reach+:SNP_CAND_TIMING_W];
      end
    end
  end

  wire [SNP_INDEX_W-1:0] seq_reach_last = seq_burst_base +
      {{(SNP_INDEX_W - SNP_CAND_TIMING_W) {1'b0}}, seq_reach_timing} + BURST_SPAN -
      {{(SNP_INDEX_W - SNP_ADV_W) {1'b0}}, cfg_window_adv};

  // Hold NCO increment changes from shortly before a taking marker until
  // the last window of every burst taken there has passed
  wire seq_next_takes = seq_burst_count >= 4'd1 && seq_burst_count <= seq_last_marker;
  wire [SNP_INDEX_W-1:0] seq_to_marker = seq_burst_next[SNP_INDEX_W-1:0] - seq_smp_index;
  wire seq_hold_marker = seq_srch_running && seq_next_takes && $signed(
      HOLD_LEAD - seq_to_marker
  ) >= 0;
  wire seq_hold_burst = seq_hold_valid && $signed(seq_hold_until - seq_smp_index) >= 0;
  wire seq_hold_take = seq_srch_running && seq_take_pending;

  assign seq_nco_hold = !seq_search_idle && (seq_hold_marker || seq_hold_burst || seq_hold_take);

  // Hold gain drives over the same stretch, starting a drive lead earlier so
  // that a change driven before it has landed when the NCO hold begins
  wire seq_gain_hold_marker = seq_srch_running && seq_next_takes && $signed(
      GAIN_HOLD_LEAD - seq_to_marker
  ) >= 0;

  assign seq_gain_hold = !seq_search_idle && (seq_gain_hold_marker || seq_hold_burst || seq_hold_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hold_valid <= 1'b0;
      seq_hold_until <= {SNP_INDEX_W{1'b0}};
    end else if (seq_srst || seq_search_idle) begin
      seq_hold_valid <= 1'b0;
    end else if (seq_take && seq_cand_kept != {CANDS{1'b0}} && (!seq_hold_valid || $signed(
            seq_reach_last - seq_hold_until
        ) > 0)) begin
      seq_hold_valid <= 1'b1;
      seq_hold_until <= seq_reach_last;
    end
  end

  // End once the bursts of the last taking marker are read, or with a lead
  wire seq_busy_now = seq_cand_busy != {CANDS{1'b0}};
  wire seq_final = seq_burst_count > seq_last_marker && !seq_take_pending;
  wire seq_lead_end = sss_lead && !seq_take_pending;
  wire seq_sss_any_done = seq_search_state == SEARCH_END && sss_job_done &&
      sss_job_done_ctx == seq_search_ctx;

  assign seq_search_sss_take = seq_sss_any_done;

  // Search sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_search_state   <= SEARCH_IDLE;
      seq_search_ctx     <= 3'd0;
      seq_search_bank    <= 1'b0;
      seq_search_run     <= 1'b0;
      seq_search_end     <= 1'b0;
      seq_period_now     <= 4'd0;
      seq_burst_next     <= {SNP_COUNT_W{1'b0}};
      seq_burst_count    <= 4'd0;
      seq_burst_base     <= {SNP_INDEX_W{1'b0}};
      seq_take_pending   <= 1'b0;
      seq_search_release <= 1'b0;
      seq_search_done    <= 1'b0;
      seq_sss_answered   <= 1'b0;
    end else if (seq_srst) begin
      seq_search_state   <= SEARCH_IDLE;
      seq_search_run     <= 1'b0;
      seq_search_end     <= 1'b0;
      seq_take_pending   <= 1'b0;
      seq_search_release <= 1'b0;
      seq_search_done    <= 1'b0;
    end else begin
      seq_search_end     <= 1'b0;
      seq_search_release <= 1'b0;
      seq_search_done    <= 1'b0;

      // Period markers, one period apart from the search start
      if (seq_burst_hit) begin
        seq_period_now   <= seq_burst_count;
        seq_burst_base   <= seq_smp_index;
        seq_burst_next   <= seq_burst_next + seq_period_step;
        seq_take_pending <= seq_marker_takes;
        if (seq_burst_count != BURSTS_MAX) begin
          seq_burst_count <= seq_burst_count + 4'd1;
        end
      end else if (seq_period_done_q) begin
        seq_take_pending <= 1'b0;
      end

      case (seq_search_state)
        SEARCH_IDLE: begin
          if (seq_search_go) begin
            seq_search_state <= SEARCH_FIRST;
            seq_search_ctx   <= seq_search_go_ctx;
            seq_search_bank  <= seq_search_go_bank;
            seq_search_run   <= 1'b1;
            seq_burst_next   <= seq_search_go_start;
            seq_burst_count  <= 4'd0;
            seq_period_now   <= 4'd0;
            seq_take_pending <= 1'b0;
            seq_sss_answered <= 1'b0;
          end
        end
        SEARCH_FIRST: begin
          if (seq_period_done_q && seq_burst_count != 4'd0) begin
            if (seq_tab_valid == {CANDS{1'b0}}) begin
              seq_search_state <= SEARCH_END;
              seq_search_run   <= 1'b0;
              seq_search_end   <= 1'b1;
            end else begin
              seq_search_state <= SEARCH_RUN;
            end
          end
        end
        SEARCH_RUN: begin
          if (!seq_busy_now && !seq_take && (seq_final || seq_lead_end)) begin
            seq_search_state <= SEARCH_END;
            seq_search_run   <= 1'b0;
            seq_search_end   <= 1'b1;
          end
        end
        SEARCH_END: begin
          if (seq_sss_any_done) begin
            seq_sss_answered <= 1'b1;
          end
          if ((seq_sss_any_done || seq_sss_answered) && seq_outstanding == 0) begin
            seq_search_state   <= SEARCH_RELEASE;
            seq_search_release <= 1'b1;
          end
        end
        SEARCH_RELEASE: begin
          seq_search_state <= SEARCH_DONE;
          seq_search_done  <= 1'b1;
        end
        default: begin
          seq_search_state <= SEARCH_IDLE;
        end
      endcase
    end
  end

  assign seq_cand_lock = seq_cand_busy;
  assign seq_search_burst = seq_burst_hit;
  assign seq_search_burst_num = seq_burst_count;
  assign seq_search_active = !seq_search_idle;
  assign seq_search_status = {
    seq_search_active ? pss_best : 2'd0,
    seq_search_active ? pss_cand_valid : 4'd0,
    seq_search_active ? seq_period_now : 4'd0,
    2'd0,
    seq_search_state == SEARCH_FIRST,
    seq_search_active
  };

endmodule
