// Sequencer dispatch, slots and job contexts

module snp_seq_slot (
    clk,
    rst_n,
    test_en,
    seq_srst,
    seq_srst_first,
    seq_count,
    seq_nominal_next,
    seq_boundary_next,
    seq_dispatch_time,
    seq_time_settled,
    seq_core_steady,
    seq_smp_valid,
    seq_smp_boundary,
    seq_smp_sym_start,
    seq_smp_sym,
    cfg_window_adv,
    cfg_deadline,
    seq_head_valid,
    seq_head_desc,
    seq_queue_pop,
    seq_late_valid,
    seq_late_bank,
    seq_late_desc,
    seq_slot_open,
    seq_slot_t,
    seq_slot_capture,
    seq_slot_pdcch_syms,
    seq_slot_pdsch,
    seq_job_valid,
    seq_job_ctx,
    seq_job_bank,
    seq_job_late,
    seq_job_desc,
    seq_slot_adv,
    seq_bank_alloc,
    seq_bank_alloc_id,
    seq_bank_release,
    seq_bank_release_id,
    grid_written,
    fe_sym_valid,
    fe_sym_index,
    fe_sym_gain,
    fe_sym_shift0,
    fe_sym_shift1,
    seq_fft_req_valid,
    fft_req_ready,
    seq_fft_req_start,
    seq_fft_req_bank,
    seq_fft_req_sym,
    seq_fft_req_gain,
    seq_fft_req_shift0,
    seq_fft_req_shift1,
    seq_fft_req_adv,
    fft_done_valid,
    fft_done_search,
    fft_done_bank,
    eq_job_done,
    eq_job_done_ctx,
    eq_job_done_flagged,
    sss_job_done,
    sss_job_done_ctx,
    seq_search_active,
    seq_search_bank,
    seq_search_sss_take,
    seq_search_release,
    seq_search_done,
    seq_search_ctx,
    seq_search_req_push,
    seq_search_req_start,
    seq_search_req_late,
    seq_search_req_sym,
    seq_search_req_gain,
    seq_search_req_shift0,
    seq_search_req_shift1,
    seq_search_rot_inc,
    seq_fft_req_search,
    seq_fft_req_late,
    seq_fft_req_rot_inc,
    seq_fft_req_rot_offset,
    seq_search_go,
    seq_search_go_ctx,
    seq_search_go_start,
    seq_search_go_bank,
    seq_req_room,
    seq_req_push_slot,
    seq_req_push_bank,
    seq_slot_starting,
    seq_slot_starting_pdsch,
    seq_event_valid,
    seq_event_code,
    seq_event_tag,
    seq_event_irq,
    seq_job_late_set,
    seq_job_no_bank_set,
    seq_ctx_used,
    seq_slots,
    seq_jobs_active,
    seq_requests_pending
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"
  `include "snp_seq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire test_en;
  input wire seq_srst;
  input wire seq_srst_first;
  input wire [SNP_COUNT_W-1:0] seq_count;
  input wire [SNP_COUNT_W-1:0] seq_nominal_next;
  input wire [SNP_COUNT_W-1:0] seq_boundary_next;
  input wire [SNP_COUNT_W-1:0] seq_dispatch_time;
  input wire seq_time_settled;
  input wire seq_core_steady;
  input wire seq_smp_valid;
  input wire seq_smp_boundary;
  input wire seq_smp_sym_start;
  input wire [SNP_SYM_W-1:0] seq_smp_sym;
  input wire [SNP_ADV_W-1:0] cfg_window_adv;
  input wire [13:0] cfg_deadline;
  input wire seq_head_valid;
  input wire [SNP_DESC_W-1:0] seq_head_desc;
  output wire seq_queue_pop;
  input wire seq_late_valid;
  input wire seq_late_bank;
  input wire [SNP_DESC_W-1:0] seq_late_desc;
  output wire [SNP_BANKS-1:0] seq_slot_open;
  output wire [SNP_BANKS*SNP_COUNT_W-1:0] seq_slot_t;
  output wire [SNP_BANKS*SNP_SYMBOLS-1:0] seq_slot_capture;
  output wire [SNP_BANKS*SNP_SYMBOLS-1:0] seq_slot_pdcch_syms;
  output wire [SNP_BANKS-1:0] seq_slot_pdsch;
  output reg seq_job_valid;
  output reg [SNP_JOB_CTX_W-1:0] seq_job_ctx;
  output reg seq_job_bank;
  output reg seq_job_late;
  output reg [SNP_DESC_W-1:0] seq_job_desc;
  output wire [SNP_BANKS*SNP_ADV_W-1:0] seq_slot_adv;
  output reg seq_bank_alloc;
  output reg seq_bank_alloc_id;
  output reg seq_bank_release;
  output reg seq_bank_release_id;
  input wire [SNP_BANKS*SNP_SYMBOLS-1:0] grid_written;
  input wire fe_sym_valid;
  input wire [SNP_SYM_W-1:0] fe_sym_index;
  input wire [SNP_GAIN_W-1:0] fe_sym_gain;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift0;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift1;
  output wire seq_fft_req_valid;
  input wire fft_req_ready;
  output wire [15:0] seq_fft_req_start;
  output wire seq_fft_req_bank;
  output wire [SNP_SYM_W-1:0] seq_fft_req_sym;
  output wire [SNP_GAIN_W-1:0] seq_fft_req_gain;
  output wire [SNP_SHIFT_W-1:0] seq_fft_req_shift0;
  output wire [SNP_SHIFT_W-1:0] seq_fft_req_shift1;
  output wire [SNP_ADV_W-1:0] seq_fft_req_adv;
  input wire fft_done_valid;
  input wire fft_done_search;
  input wire fft_done_bank;
  input wire eq_job_done;
  input wire [SNP_JOB_CTX_W-1:0] eq_job_done_ctx;
  input wire eq_job_done_flagged;
  input wire sss_job_done;
  input wire [SNP_JOB_CTX_W-1:0] sss_job_done_ctx;
  input wire seq_search_active;
  input wire seq_search_bank;
  input wire seq_search_sss_take;
  input wire seq_search_release;
  input wire seq_search_done;
  input wire [SNP_JOB_CTX_W-1:0] seq_search_ctx;
  input wire seq_search_req_push;
  input wire [15:0] seq_search_req_start;
  input wire seq_search_req_late;
  input wire [SNP_SEARCH_SLOT_W-1:0] seq_search_req_sym;
  input wire [SNP_GAIN_W-1:0] seq_search_req_gain;
  input wire [SNP_SHIFT_W-1:0] seq_search_req_shift0;
  input wire [SNP_SHIFT_W-1:0] seq_search_req_shift1;
  input wire [SNP_CAND_ROT_BUS_W-1:0] seq_search_rot_inc;
  output wire seq_fft_req_search;
  output wire seq_fft_req_late;
  output wire [SNP_PHASE_W-1:0] seq_fft_req_rot_inc;
  output wire [SNP_ROT_OFFSET_W-1:0] seq_fft_req_rot_offset;
  output wire seq_search_go;
  output wire [SNP_JOB_CTX_W-1:0] seq_search_go_ctx;
  output wire [SNP_COUNT_W-1:0] seq_search_go_start;
  output wire seq_search_go_bank;
  output wire seq_req_room;
  output wire seq_req_push_slot;
  output wire seq_req_push_bank;
  output wire seq_slot_starting;
  output wire seq_slot_starting_pdsch;
  output wire seq_event_valid;
  output wire [3:0] seq_event_code;
  output wire [3:0] seq_event_tag;
  output wire seq_event_irq;
  output wire seq_job_late_set;
  output wire seq_job_no_bank_set;
  output wire [2:0] seq_ctx_used;
  output wire [1:0] seq_slots;
  output wire seq_jobs_active;
  output wire seq_requests_pending;


  // Slot state, one slot per bank
  reg [1:0] seq_slot_valid;
  reg [1:0] seq_slot_started;
  reg [1:0] seq_slot_adv_load;
  wire [63:0] seq_slot_time[0:SNP_BANKS-1];
  wire [15:0] seq_slot_base[0:SNP_BANKS-1];
  wire [63:0] seq_slot_deadline[0:SNP_BANKS-1];
  reg [13:0] seq_slot_syms[0:SNP_BANKS-1];
  reg [13:0] seq_slot_issued[0:SNP_BANKS-1];
  reg [13:0] seq_slot_cap[0:SNP_BANKS-1];
  reg [13:0] seq_slot_pdcch[0:SNP_BANKS-1];
  reg [1:0] seq_slot_has_pdsch;
  reg [2:0] seq_slot_jobs[0:SNP_BANKS-1];
  reg [3:0] seq_slot_outstanding[0:SNP_BANKS-1];
  reg [5:0] seq_slot_window[0:SNP_BANKS-1];
  reg seq_release_b1;

  // Context state from snp_seq_ctx
  wire seq_done_busy;
  wire seq_done_in_slot;
  wire seq_done_bank;
  wire seq_ctx_any;
  wire [2:0] seq_free_ctx;
  wire seq_ctx_available;

  // Head flags, registered from the queue head
  reg seq_head_ok_s1;
  reg seq_head_before_s1;
  reg seq_head_match_s1;
  reg seq_count_equal_s1;
  reg seq_count_past_s1;
  reg [1:0] seq_head_slot_s1;
  reg seq_head_no_bank_s1;
  reg seq_head_moved;
  reg seq_count_moved;

  // Slots rejected for no bank
  reg seq_no_bank_valid;
  reg [63:0] seq_no_bank_t;

  // Late PDSCH waiting for a context
  reg seq_late_pending;
  reg seq_late_pending_bank;
  reg [SNP_DESC_W-1:0] seq_late_pending_desc;


  // Head fields
  wire [63:0] seq_head_t = seq_head_desc[SNP_DESC_T_LSB+:SNP_DESC_T_W];
  wire [1:0] seq_head_type = seq_head_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W];
  wire [13:0] seq_head_capture = seq_head_desc[SNP_DESC_D5_LSB+SNP_D5_CAPTURE_LSB+:SNP_SYMBOLS];
  reg [13:0] seq_head_syms;
  always @(*) begin : mark_head_syms
    integer index;
    for (index = 0; index < SNP_SYMBOLS; index = index + 1) begin
      seq_head_syms[index] = index >= seq_head_desc[SNP_D0_START_SYM_LSB+:SNP_SYM_W] &&
          index < {28'd0, seq_head_desc[SNP_D0_START_SYM_LSB+:SNP_SYM_W]} +
          {28'd0, seq_head_desc[SNP_D0_NUM_SYM_LSB+:SNP_SYM_W]};
    end
  end

  // Evaluate the head against the next slot start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_head_ok_s1      <= 1'b0;
      seq_head_before_s1  <= 1'b0;
      seq_head_match_s1   <= 1'b0;
      seq_count_equal_s1  <= 1'b0;
      seq_count_past_s1   <= 1'b0;
      seq_head_slot_s1    <= 2'd0;
      seq_head_no_bank_s1 <= 1'b0;
      seq_head_moved      <= 1'b0;
      seq_count_moved     <= 1'b0;
    end else begin
      seq_head_ok_s1      <= seq_head_valid;
      seq_head_before_s1  <= $signed(seq_head_t) < $signed(seq_nominal_next);
      seq_head_match_s1   <= seq_head_t == seq_nominal_next;
      seq_count_equal_s1  <= seq_count == seq_dispatch_time;
      seq_count_past_s1   <= $signed(seq_count) > $signed(seq_dispatch_time);
      seq_head_slot_s1[0] <= seq_slot_valid[0] && seq_head_t == seq_slot_time[0];
      seq_head_slot_s1[1] <= seq_slot_valid[1] && seq_head_t == seq_slot_time[1];
      seq_head_no_bank_s1 <= seq_no_bank_valid && seq_head_t == seq_no_bank_t;
      seq_head_moved      <= seq_queue_pop;
      seq_count_moved     <= seq_smp_valid;
    end
  end

  // Decide on the head. Decide only in a cycle whose clk_core edge loaded the flags and
  // whose next edge takes the pop, because an access in DRX sleep runs clk_core for a few
  // cycles only and the flags can then be older than the boundary and counter they meet.
  wire seq_decide = seq_head_ok_s1 && seq_head_valid && seq_time_settled && !seq_head_moved &&
      !seq_count_moved && seq_core_steady && !seq_srst;
  wire seq_head_search = seq_head_type == SNP_JOB_SEARCH;

  wire seq_is_late = seq_head_before_s1 || (seq_head_match_s1 && seq_count_past_s1);
  wire seq_is_due = seq_head_match_s1 && seq_count_equal_s1;
  wire seq_joins = seq_head_slot_s1 != 2'd0 && !seq_head_search;
  wire seq_join_bank = !seq_head_slot_s1[0];
  // The search holds one bank, and the other stays free for a slot
  wire [1:0] seq_search_held = {
    seq_search_active && seq_search_bank, seq_search_active && !seq_search_bank
  };
  wire [1:0] seq_bank_used = seq_slot_valid | seq_search_held;
  wire seq_bank_free = seq_bank_used != 2'b11;
  wire seq_free_bank = seq_bank_used[0];
  wire seq_late_reject = seq_decide && seq_is_late && !seq_done_busy;
  wire seq_join_go = seq_decide && !seq_is_late && seq_is_due && seq_joins && seq_ctx_available;
  wire seq_alloc_go = seq_decide && !seq_is_late && seq_is_due && !seq_joins &&
      !seq_head_search && !seq_head_no_bank_s1 && seq_bank_free && seq_ctx_available;

  // A search takes one free bank, and only one search runs at a time
  assign seq_search_go = seq_decide && !seq_is_late && seq_is_due && seq_head_search &&
      !seq_search_active && seq_bank_free && seq_ctx_available;
  assign seq_search_go_ctx = seq_free_ctx;
  assign seq_search_go_start = seq_boundary_next;
  assign seq_search_go_bank = seq_free_bank;

  wire seq_no_bank_reject = seq_decide && !seq_is_late && seq_is_due && !seq_done_busy &&
      !seq_join_go && !seq_alloc_go && !seq_search_go;
  wire seq_dispatch = seq_join_go || seq_alloc_go || seq_search_go;
  wire seq_dispatch_bank = seq_joins ? seq_join_bank : seq_free_bank;

  assign seq_queue_pop = seq_dispatch || seq_late_reject || seq_no_bank_reject;

  // Late PDSCH dispatch when the dispatcher is quiet
  wire seq_late_go = seq_late_pending && !seq_srst && !seq_queue_pop && seq_ctx_available;
  wire seq_late_drop = seq_late_pending && !seq_srst && !seq_queue_pop && !seq_ctx_available &&
      !seq_done_busy;

  // Record slots rejected for no bank
  wire seq_no_bank_load = seq_no_bank_reject && !seq_joins && !seq_head_search && !seq_bank_free;
  wire seq_no_bank_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_no_bank_valid <= 1'b0;
    end else if (seq_srst) begin
      seq_no_bank_valid <= 1'b0;
    end else if (seq_no_bank_load) begin
      seq_no_bank_valid <= 1'b1;
    end
  end

  snp_clk_gate u_gate_no_bank (
      .clk    (clk),
      .en     (seq_no_bank_load),
      .test_en(test_en),
      .gclk   (seq_no_bank_clk)
  );

  always @(posedge seq_no_bank_clk) begin
    if (seq_no_bank_load) begin
      seq_no_bank_t <= seq_head_t;
    end
  end

  // Hold a late PDSCH until a context is free
  wire seq_late_clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_late_pending      <= 1'b0;
      seq_late_pending_bank <= 1'b0;
    end else if (seq_srst) begin
      seq_late_pending <= 1'b0;
    end else if (seq_late_valid) begin
      seq_late_pending      <= 1'b1;
      seq_late_pending_bank <= seq_late_bank;
    end else if (seq_late_go || seq_late_drop) begin
      seq_late_pending <= 1'b0;
    end
  end

  snp_clk_gate u_gate_late (
      .clk    (clk),
      .en     (seq_late_valid && !seq_srst),
      .test_en(test_en),
      .gclk   (seq_late_clk)
  );

  always @(posedge seq_late_clk) begin
    if (seq_late_valid && !seq_srst) begin
      seq_late_pending_desc <= seq_late_desc;
    end
  end

  // Drive the dispatch bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_job_valid     <= 1'b0;
      seq_job_ctx       <= 3'd0;
      seq_job_bank      <= 1'b0;
      seq_job_late      <= 1'b0;
      seq_bank_alloc    <= 1'b0;
      seq_bank_alloc_id <= 1'b0;
    end else begin
      seq_job_valid  <= seq_dispatch || seq_late_go;
      seq_bank_alloc <= seq_alloc_go || seq_search_go;
      if (seq_alloc_go || seq_search_go) begin
        seq_bank_alloc_id <= seq_free_bank;
      end
      if (seq_dispatch) begin
        seq_job_ctx  <= seq_free_ctx;
        seq_job_bank <= seq_dispatch_bank;
        seq_job_late <= 1'b0;
      end else if (seq_late_go) begin
        seq_job_ctx  <= seq_free_ctx;
        seq_job_bank <= seq_late_pending_bank;
        seq_job_late <= 1'b1;
      end
    end
  end

  // Load the dispatched descriptor
  wire seq_job_load = seq_dispatch || seq_late_go;
  wire seq_job_clk;

  snp_clk_gate u_gate_job (
      .clk    (clk),
      .en     (seq_job_load),
      .test_en(test_en),
      .gclk   (seq_job_clk)
  );

  always @(posedge seq_job_clk) begin
    if (seq_dispatch) begin
      seq_job_desc <= seq_head_desc;
    end else if (seq_late_go) begin
      seq_job_desc <= seq_late_pending_desc;
    end
  end

  // Job contexts and events

  snp_seq_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .seq_srst(seq_srst),
      .seq_dispatch(seq_dispatch),
      .seq_late_go(seq_late_go),
      .seq_search_go(seq_search_go),
      .seq_dispatch_bank(seq_dispatch_bank),
      .seq_head_desc(seq_head_desc),
      .seq_late_pending_bank(seq_late_pending_bank),
      .seq_late_pending_desc(seq_late_pending_desc),
      .seq_late_reject(seq_late_reject),
      .seq_no_bank_reject(seq_no_bank_reject),
      .seq_late_drop(seq_late_drop),
      .eq_job_done(eq_job_done),
      .eq_job_done_ctx(eq_job_done_ctx),
      .eq_job_done_flagged(eq_job_done_flagged),
      .sss_job_done(sss_job_done),
      .sss_job_done_ctx(sss_job_done_ctx),
      .seq_search_sss_take(seq_search_sss_take),
      .seq_search_done(seq_search_done),
      .seq_search_ctx(seq_search_ctx),
      .seq_free_ctx(seq_free_ctx),
      .seq_ctx_available(seq_ctx_available),
      .seq_done_busy(seq_done_busy),
      .seq_done_in_slot(seq_done_in_slot),
      .seq_done_bank(seq_done_bank),
      .seq_ctx_any(seq_ctx_any),
      .seq_ctx_used(seq_ctx_used),
      .seq_event_valid(seq_event_valid),
      .seq_event_code(seq_event_code),
      .seq_event_tag(seq_event_tag),
      .seq_event_irq(seq_event_irq),
      .seq_job_late_set(seq_job_late_set),
      .seq_job_no_bank_set(seq_job_no_bank_set)
  );

  // FFT requests from the symbol records and the search
  wire        seq_req_push;
  wire        seq_record_bank;
  wire        seq_req_empty;
  wire [27:0] seq_slot_syms_flat;
  wire [27:0] seq_slot_issued_flat;
  wire [31:0] seq_slot_base_flat;

  // Record bank of a queued request, for the ramp table
  assign seq_req_push_slot = seq_req_push;
  assign seq_req_push_bank = seq_record_bank;

  assign seq_slot_syms_flat = {seq_slot_syms[1], seq_slot_syms[0]};
  assign seq_slot_issued_flat = {seq_slot_issued[1], seq_slot_issued[0]};
  assign seq_slot_base_flat = {seq_slot_base[1], seq_slot_base[0]};

  snp_seq_request u_request (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .test_en               (test_en),
      .seq_srst              (seq_srst),
      .seq_smp_boundary      (seq_smp_boundary),
      .seq_smp_sym_start     (seq_smp_sym_start),
      .seq_smp_sym           (seq_smp_sym),
      .seq_slot_valid        (seq_slot_valid),
      .seq_slot_started      (seq_slot_started),
      .seq_slot_syms         (seq_slot_syms_flat),
      .seq_slot_issued       (seq_slot_issued_flat),
      .seq_slot_base         (seq_slot_base_flat),
      .seq_slot_window       (seq_slot_adv),
      .seq_bank_release      (seq_bank_release),
      .seq_bank_release_id   (seq_bank_release_id),
      .fe_sym_valid          (fe_sym_valid),
      .fe_sym_index          (fe_sym_index),
      .fe_sym_gain           (fe_sym_gain),
      .fe_sym_shift0         (fe_sym_shift0),
      .fe_sym_shift1         (fe_sym_shift1),
      .seq_search_req_push   (seq_search_req_push),
      .seq_search_req_start  (seq_search_req_start),
      .seq_search_req_late   (seq_search_req_late),
      .seq_search_req_bank   (seq_search_bank),
      .seq_search_req_sym    (seq_search_req_sym),
      .seq_search_req_gain   (seq_search_req_gain),
      .seq_search_req_shift0 (seq_search_req_shift0),
      .seq_search_req_shift1 (seq_search_req_shift1),
      .seq_search_rot_inc    (seq_search_rot_inc),
      .seq_req_push          (seq_req_push),
      .seq_record_bank       (seq_record_bank),
      .seq_req_room          (seq_req_room),
      .seq_req_empty         (seq_req_empty),
      .seq_fft_req_valid     (seq_fft_req_valid),
      .fft_req_ready         (fft_req_ready),
      .seq_fft_req_start     (seq_fft_req_start),
      .seq_fft_req_bank      (seq_fft_req_bank),
      .seq_fft_req_sym       (seq_fft_req_sym),
      .seq_fft_req_gain      (seq_fft_req_gain),
      .seq_fft_req_shift0    (seq_fft_req_shift0),
      .seq_fft_req_shift1    (seq_fft_req_shift1),
      .seq_fft_req_adv       (seq_fft_req_adv),
      .seq_fft_req_search    (seq_fft_req_search),
      .seq_fft_req_late      (seq_fft_req_late),
      .seq_fft_req_rot_inc   (seq_fft_req_rot_inc),
      .seq_fft_req_rot_offset(seq_fft_req_rot_offset)
  );

  // Deadlines and the release condition of each slot
  wire [1:0] seq_deadline_past;
  wire [1:0] seq_release_ready;
  genvar bank;
  generate
    for (bank = 0; bank < SNP_BANKS; bank = bank + 1) begin : g_slot
      assign seq_deadline_past[bank] = $signed(seq_count) > $signed(seq_slot_deadline[bank]);
      assign seq_release_ready[bank] = seq_slot_valid[bank] && seq_slot_started[bank] &&
          seq_deadline_past[bank] && seq_slot_jobs[bank] == 3'd0 &&
          seq_slot_outstanding[bank] == 4'd0 &&
          (seq_slot_issued[bank] & ~grid_written[14*bank+:14]) == 14'd0 &&
          !(seq_late_pending && seq_late_pending_bank == bank) &&
          !(seq_late_valid && seq_late_bank == bank) &&
          !(seq_bank_release && seq_bank_release_id == bank);
      assign seq_slot_open[bank] = seq_slot_valid[bank] && seq_slot_cap[bank] != 14'd0 &&
          !seq_deadline_past[bank];
      assign seq_slot_t[64*bank+:64] = seq_slot_time[bank];
      assign seq_slot_capture[14*bank+:14] = seq_slot_cap[bank];
      assign seq_slot_pdcch_syms[14*bank+:14] = seq_slot_pdcch[bank];
      assign seq_slot_pdsch[bank] = seq_slot_has_pdsch[bank];
      assign seq_slot_adv[6*bank+:6] = seq_slot_window[bank];
    end
  endgenerate

  wire seq_release_go = !seq_srst && seq_release_ready != 2'd0;
  wire seq_release_bank = !seq_release_ready[0];

  // Release banks, both in turn during the soft reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_bank_release    <= 1'b0;
      seq_bank_release_id <= 1'b0;
      seq_release_b1      <= 1'b0;
    end else if (seq_srst) begin
      seq_release_b1 <= seq_srst_first && seq_slot_valid[1];
      if (seq_srst_first) begin
        seq_bank_release    <= seq_slot_valid[0];
        seq_bank_release_id <= 1'b0;
      end else begin
        seq_bank_release    <= seq_release_b1;
        seq_bank_release_id <= 1'b1;
      end
    end else begin
      seq_bank_release <= seq_release_go || seq_search_release;
      if (seq_release_go) begin
        seq_bank_release_id <= seq_release_bank;
      end else if (seq_search_release) begin
        seq_bank_release_id <= seq_search_bank;
      end
    end
  end

  // Update each slot
  generate
    for (bank = 0; bank < SNP_BANKS; bank = bank + 1) begin : g_slot_state
      wire seq_here_dispatch = seq_dispatch && !seq_search_go && seq_dispatch_bank == bank;
      wire seq_here_alloc = seq_alloc_go && seq_free_bank == bank;
      wire seq_here_late = seq_late_valid && seq_late_bank == bank;
      wire seq_here_late_drop = seq_late_drop && seq_late_pending_bank == bank;
      wire seq_here_done = seq_done_in_slot && seq_done_bank == bank;
      wire seq_here_push = seq_req_push && seq_record_bank == bank;
      wire seq_here_fft_done = fft_done_valid && !fft_done_search && fft_done_bank == bank;
      wire seq_here_release = seq_release_go && seq_release_bank == bank;
      wire [2:0] seq_jobs_up = {2'd0, seq_here_dispatch || seq_here_late};
      wire [2:0] seq_jobs_down = {2'd0, seq_here_done || seq_here_late_drop};
      wire [3:0] seq_req_up = {3'd0, seq_here_push};
      wire [3:0] seq_req_down = {3'd0, seq_here_fft_done && seq_slot_outstanding[bank] != 4'd0};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_slot_valid[bank]       <= 1'b0;
          seq_slot_started[bank]     <= 1'b0;
          seq_slot_adv_load[bank]    <= 1'b0;
          seq_slot_syms[bank]        <= 14'd0;
          seq_slot_issued[bank]      <= 14'd0;
          seq_slot_cap[bank]         <= 14'd0;
          seq_slot_pdcch[bank]       <= 14'd0;
          seq_slot_has_pdsch[bank]   <= 1'b0;
          seq_slot_jobs[bank]        <= 3'd0;
          seq_slot_outstanding[bank] <= 4'd0;
          seq_slot_window[bank]      <= 6'd0;
        end else if (seq_srst || seq_here_release) begin
          seq_slot_valid[bank]       <= 1'b0;
          seq_slot_started[bank]     <= 1'b0;
          seq_slot_adv_load[bank]    <= 1'b0;
          seq_slot_syms[bank]        <= 14'd0;
          seq_slot_issued[bank]      <= 14'd0;
          seq_slot_cap[bank]         <= 14'd0;
          seq_slot_pdcch[bank]       <= 14'd0;
          seq_slot_has_pdsch[bank]   <= 1'b0;
          seq_slot_jobs[bank]        <= 3'd0;
          seq_slot_outstanding[bank] <= 4'd0;
        end else begin
          if (seq_here_alloc) begin
            seq_slot_valid[bank] <= 1'b1;
          end
          if (seq_here_dispatch) begin
            seq_slot_syms[bank] <= seq_slot_syms[bank] | seq_head_syms | seq_head_capture;
            seq_slot_cap[bank]  <= seq_slot_cap[bank] | seq_head_capture;
            if (seq_head_type == SNP_JOB_PDCCH) begin
              seq_slot_pdcch[bank] <= seq_slot_pdcch[bank] | seq_head_syms;
            end
            if (seq_head_type == SNP_JOB_PDSCH) begin
              seq_slot_has_pdsch[bank] <= 1'b1;
            end
          end
          if (seq_here_late) begin
            seq_slot_has_pdsch[bank] <= 1'b1;
          end
          if (seq_here_late_drop) begin
            seq_slot_has_pdsch[bank] <= 1'b0;
          end

          // Start the slot on its boundary and latch the committed advance
          if (seq_smp_boundary && seq_slot_valid[bank] && !seq_slot_started[bank]) begin
            seq_slot_started[bank]  <= 1'b1;
            seq_slot_adv_load[bank] <= 1'b1;
          end else begin
            seq_slot_adv_load[bank] <= 1'b0;
          end
          if (seq_slot_adv_load[bank]) begin
            seq_slot_window[bank] <= cfg_window_adv;
          end

          if (seq_here_push) begin
            seq_slot_issued[bank][fe_sym_index] <= 1'b1;
          end
          seq_slot_jobs[bank] <= seq_slot_jobs[bank] + seq_jobs_up - seq_jobs_down;
          seq_slot_outstanding[bank] <= seq_slot_outstanding[bank] + seq_req_up - seq_req_down;
        end
      end

      // Load the slot context on its allocation
      wire seq_context_clk;

      snp_clk_gate u_gate_context (
          .clk    (clk),
          .en     (seq_here_alloc && !seq_srst),
          .test_en(test_en),
          .gclk   (seq_context_clk)
      );

      reg [63:0] seq_time_q;
      reg [15:0] seq_base_q;
      reg [63:0] seq_deadline_q;

      always @(posedge seq_context_clk) begin
        if (seq_here_alloc && !seq_srst) begin
          seq_time_q     <= seq_head_t;
          seq_base_q     <= seq_boundary_next[15:0];
          seq_deadline_q <= seq_boundary_next + {50'd0, cfg_deadline};
        end
      end

      assign seq_slot_time[bank]     = seq_time_q;
      assign seq_slot_base[bank]     = seq_base_q;
      assign seq_slot_deadline[bank] = seq_deadline_q;
    end
  endgenerate

  // Slot that starts at the current boundary, for the loops' expectations
  wire seq_start_bank = !(seq_slot_valid[0] && !seq_slot_started[0]);
  assign seq_slot_starting = seq_slot_valid[0] && !seq_slot_started[0] ||
      seq_slot_valid[1] && !seq_slot_started[1];
  assign seq_slot_starting_pdsch = seq_slot_has_pdsch[seq_start_bank];

  assign seq_slots = {seq_slot_valid == 2'b11, seq_slot_valid == 2'b01 || seq_slot_valid == 2'b10};
  assign seq_jobs_active = seq_ctx_any || seq_late_pending;
  assign seq_requests_pending = !seq_req_empty || seq_slot_outstanding[0] != 4'd0 ||
      seq_slot_outstanding[1] != 4'd0 || seq_slot_valid != 2'd0 || seq_search_active;

endmodule
