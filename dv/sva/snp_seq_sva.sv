// Sequencer checkers

module snp_seq_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         trx_strobe,
    input logic         cfg_gating,
    input logic         csr_push_req,
    input logic         seq_push_ack,
    input logic         seq_smp_valid,
    input logic         seq_smp_boundary,
    input logic         seq_smp_sym_start,
    input logic [  3:0] seq_smp_sym,
    input logic         seq_srst,
    input logic         seq_job_valid,
    input logic [  2:0] seq_job_ctx,
    input logic [191:0] seq_job_desc,
    input logic         seq_bank_alloc,
    input logic         seq_bank_alloc_id,
    input logic         seq_job_bank,
    input logic         seq_bank_release,
    input logic         seq_fft_req_valid,
    input logic         fft_req_ready,
    input logic [ 15:0] seq_fft_req_start,
    input logic         seq_fft_req_bank,
    input logic [  3:0] seq_fft_req_sym,
    input logic         fft_done_valid,
    input logic [  3:0] fft_done_sym,
    input logic [  3:0] seq_queue_count,
    input logic [  2:0] seq_ctx_used,
    input logic         seq_event_valid,
    input logic         fe_idle,
    input logic         fft_idle,
    input logic         grid_idle,
    input logic         rs_idle,
    input logic         chest_idle,
    input logic         eq_idle,
    input logic         seq_gate_fe,
    input logic         seq_gate_fft,
    input logic         seq_gate_buf,
    input logic         seq_gate_grid,
    input logic         seq_gate_rs,
    input logic         seq_gate_chest,
    input logic         seq_gate_eq,
    input logic         seq_gate_csr,
    input logic         seq_buf_sleep,
    input logic         fe_buf_we,
    input logic         pss_idle,
    input logic         sss_idle,
    input logic         trk_idle,
    input logic         seq_search_run,
    input logic         seq_sss_start,
    input logic         seq_gate_pss,
    input logic         seq_gate_sss,
    input logic         seq_gate_trk,
    input logic         seq_search_burst,
    input logic         seq_search_end,
    input logic [  3:0] seq_cand_lock,
    input logic [  1:0] seq_sss_cand,
    input logic         seq_fft_req_search,
    input logic         fft_done_search,
    input logic [ 31:0] seq_fft_req_rot_inc,
    input logic [ 11:0] seq_fft_req_rot_offset,
    input logic         seq_drx_hold_fe,
    input logic         seq_smp_accept,
    input logic [  9:0] seq_smp_skip,
    input logic [ 31:0] seq_smp_skip_phase,
    input logic         seq_drx_hold_trk
);

  wire all_open = seq_gate_fe && seq_gate_fft && seq_gate_buf && seq_gate_grid && seq_gate_rs &&
      seq_gate_chest && seq_gate_eq && seq_gate_csr && seq_gate_pss && seq_gate_sss && seq_gate_trk;

  // Samples and boundaries
  a_sample_gap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_valid |=> !seq_smp_valid [* 7])
  else $error("snp_seq: samples closer than 8 cycles");

  a_sample_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_valid |-> $past(trx_strobe))
  else $error("snp_seq: sample without a strobe");

  a_boundary_is_symbol_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_smp_boundary |-> seq_smp_accept && seq_smp_sym_start && seq_smp_sym == 4'd0)
  else $error("snp_seq: boundary not on the start of symbol 0");

  // Samples passed to snp_fe and the count of those it did not take
  a_sample_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_smp_valid == (seq_smp_accept && !seq_drx_hold_fe))
  else $error("snp_seq: sample passed to snp_fe against the DRX hold");

  a_skip_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_smp_valid |=> seq_smp_skip == 10'd0 && seq_smp_skip_phase == 32'd0)
  else $error("snp_seq: untaken count not restarted by a taken sample");

  a_skip_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_smp_accept && !seq_smp_valid |=> seq_smp_skip == ($past(
      seq_smp_skip
  ) == 10'h3FF ? 10'h3FF : $past(
      seq_smp_skip
  ) + 10'd1))
  else $error("snp_seq: untaken sample not counted");

  a_symbol_range :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_sym_start |-> seq_smp_sym < 4'd14)
  else $error("snp_seq: symbol %0d out of range", seq_smp_sym);

  // Push handshake
  a_push_answer :
  assert property (@(posedge clk) disable iff (!rst_n) csr_push_req |=> seq_push_ack)
  else $error("snp_seq: push not answered in the next cycle");

  a_push_no_stray_answer :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_ack |-> $past(csr_push_req))
  else $error("snp_seq: push answer without a request");

  // Dispatch
  a_context_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_job_valid |-> seq_job_ctx < 3'd6 && !$isunknown(
      {seq_job_ctx, seq_job_bank, seq_job_desc}
  ))
  else $error("snp_seq: bad dispatch context %0d", seq_job_ctx);

  // A slot or a search takes its bank with its dispatch
  a_alloc_with_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_bank_alloc |-> seq_job_valid && seq_job_bank == seq_bank_alloc_id)
  else $error("snp_seq: bank allocated without a dispatch to it");

  // Slot requests pass the derotator unrotated
  a_slot_request_unrotated :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fft_req_valid && !seq_fft_req_search |-> seq_fft_req_rot_inc == 32'd0 &&
      seq_fft_req_rot_offset == 12'd0)
  else $error("snp_seq: slot request with a derotation");

  a_alloc_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_bank_alloc && seq_bank_release))
  else $error("snp_seq: allocation and release in one cycle");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_queue_count <= 4'd8 && seq_ctx_used <= 3'd6)
  else $error("snp_seq: queue %0d or contexts %0d out of range", seq_queue_count, seq_ctx_used);

  a_no_event_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srst |-> !seq_job_valid)
  else $error("snp_seq: dispatch during the soft reset");

  // FFT requests hold until taken
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_fft_req_valid && !fft_req_ready |=>
      seq_fft_req_valid && $stable(
      {seq_fft_req_start, seq_fft_req_bank, seq_fft_req_sym, seq_fft_req_search}
  ))
  else $error("snp_seq: FFT request changed while waiting");

  a_done_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_done_valid |-> fft_done_sym < 4'd14 || fft_done_search)
  else $error("snp_seq: FFT completion for symbol %0d", fft_done_sym);

  // Soft reset lasts two cycles, with every gate open around it
  a_srst_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(seq_srst) |=> seq_srst ##1 !seq_srst)
  else $error("snp_seq: soft reset not two cycles long");

  a_srst_gates :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srst || $fell(seq_srst) |-> all_open)
  else $error("snp_seq: a gate closed during the soft reset or the cycle after it");

  a_srst_gates_before :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(seq_srst) |-> $past(all_open))
  else $error("snp_seq: a gate closed in the cycle before the soft reset");

  // No unit is gated while it holds data or work
  a_gating_off :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_gating |-> all_open)
  else $error("snp_seq: a gate closed with gating off");

  a_busy_units_clocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_idle || seq_gate_fe) && (fft_idle || seq_gate_fft) && (grid_idle || seq_gate_grid) &&
      (rs_idle || seq_gate_rs) && (chest_idle || seq_gate_chest) && (eq_idle || seq_gate_eq) &&
      (pss_idle || seq_gate_pss) && (sss_idle || seq_gate_sss) && (trk_idle || seq_gate_trk))
  else $error("snp_seq: a busy unit was gated");

  a_work_opens_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!seq_smp_valid || seq_drx_hold_fe || seq_gate_fe) && (!seq_fft_req_valid || seq_gate_fft) &&
      (!seq_job_valid || seq_gate_chest && seq_gate_eq) &&
      (!(seq_bank_alloc || seq_bank_release) || seq_gate_grid) &&
      (!seq_search_run || seq_gate_pss) && (!seq_search_end || seq_gate_pss && seq_gate_sss) &&
      (!seq_sss_start || seq_gate_sss) && (!seq_job_valid || seq_gate_sss) &&
      (!seq_smp_boundary || seq_drx_hold_trk || seq_gate_trk))
  else $error("snp_seq: a request met a closed gate");

  // Input buffer clocked for every write and awake for every request
  logic [3:0] fft_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_held <= 4'd0;
    end else if (seq_srst) begin
      fft_held <= 4'd0;
    end else begin
      fft_held <= fft_held + 4'(seq_fft_req_valid && fft_req_ready) - 4'(fft_done_valid);
    end
  end

  a_buf_clocked_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) fe_buf_we |-> seq_gate_buf)
  else $error("snp_seq: buffer write with the buffer gate closed");

  a_buf_open_for_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fft_req_valid |-> seq_gate_fft && seq_gate_buf && !seq_buf_sleep)
  else $error("snp_seq: FFT request with the buffer gated or asleep");

  a_buf_awake_with_request :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      fft_held != 4'd0 |-> !seq_buf_sleep)
  else $error("snp_seq: input buffer asleep with %0d requests inside snp_fft", fft_held);

  // Search marks
  a_burst_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) seq_search_burst |-> seq_search_run)
  else $error("snp_seq: burst mark outside a search");

  a_end_drops_run :
  assert property (@(posedge clk) disable iff (!rst_n) seq_search_end |-> !seq_search_run)
  else $error("snp_seq: search end with the search still running");

  a_run_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_search_run
  ) |-> seq_search_end || $past(
      seq_srst
  ))
  else $error("snp_seq: search stopped without an end mark or a soft reset");

  a_start_locked :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sss_start |-> seq_cand_lock[seq_sss_cand])
  else $error("snp_seq: snp_sss started on an unlocked candidate");

  c_boundary :
  cover property (@(posedge clk) seq_smp_boundary);
  c_dispatch :
  cover property (@(posedge clk) seq_job_valid);
  c_event :
  cover property (@(posedge clk) seq_event_valid);

endmodule

// Request FIFO and slot bookkeeping
module snp_seq_slot_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       seq_srst,
    input logic       seq_record_hit,
    input logic       seq_req_full,
    input logic       seq_dispatch,
    input logic       seq_late_go,
    input logic [5:0] seq_ctx_valid,
    input logic [1:0] seq_slot_valid,
    input logic       seq_search_active,
    input logic       sss_job_done,
    input logic       seq_sss_done_q,
    input logic       seq_search_done,
    input logic       seq_srch_done_q
);

  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_record_hit |-> !seq_req_full)
  else $error("snp_seq: FFT request dropped on a full FIFO");

  a_one_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_dispatch && seq_late_go))
  else $error("snp_seq: two dispatches in one cycle");

  a_dispatch_has_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_dispatch || seq_late_go |-> seq_ctx_valid != 6'h3F)
  else $error("snp_seq: dispatch without a free context");

  a_contexts_need_slots :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_ctx_valid != 6'd0 |-> seq_slot_valid != 2'd0 || seq_search_active || seq_search_done ||
      seq_srch_done_q)
  else $error("snp_seq: job context open with no slot in flight");

  a_sss_done_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sss_done_q |-> !sss_job_done)
  else $error("snp_seq: second SSB completion while one is held");

  a_search_done_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srch_done_q |-> !seq_search_done)
  else $error("snp_seq: second search completion while one is held");

endmodule

// Search windows, held takes and the NCO hold
module snp_seq_search_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        seq_issue,
    input logic [ 3:0] seq_pick,
    input logic [ 3:0] seq_cand_reading,
    input logic [ 3:0] seq_load,
    input logic [15:0] seq_new_overlap,
    input logic [ 4:0] seq_outstanding,
    input logic        seq_rec_seen,
    input logic        seq_rec_valid_s1,
    input logic [15:0] seq_req_wait,
    input logic [15:0] seq_rec_reach
);

  a_request_not_while_read :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_issue |-> !seq_cand_reading[seq_pick[3:2]])
  else $error("snp_seq: candidate %0d transformed while snp_sss reads it", seq_pick[3:2]);

  a_search_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_issue |-> seq_outstanding < 5'd8)
  else $error("snp_seq: search window issued with the FFT search queue full");

  // Waiting windows still reachable by a record
  a_window_reachable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_rec_seen && !seq_rec_valid_s1 |-> (seq_req_wait & ~seq_rec_reach) == 16'd0)
  else
    $error("snp_seq: search windows %h wait behind the last record", seq_req_wait & ~seq_rec_reach);

  c_request_waits_for_read :
  cover property (@(posedge clk) seq_cand_reading != 4'd0 && seq_issue);
  c_load_behind_record :
  cover property (@(posedge clk) seq_load != 4'd0 && seq_new_overlap != 16'd0);

endmodule

// Candidate takes
module snp_seq_search_cand_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       seq_srst,
    input logic [3:0] seq_cand_next,
    input logic [3:0] seq_hold,
    input logic [3:0] seq_load_next,
    input logic       seq_start_fire,
    input logic [1:0] seq_start_cand,
    input logic [3:0] seq_cand_reading,
    input logic [3:0] seq_too_close
);

  a_one_held_take :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      (seq_hold & seq_cand_next & ~seq_load_next) == 4'd0)
  else $error("snp_seq: second take held for a candidate, one burst lost");

  a_start_once_per_read :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      seq_start_fire |-> !seq_cand_reading[seq_start_cand])
  else
    $error("snp_seq: snp_sss started on candidate %0d before its last read ended", seq_start_cand);

  c_held_take :
  cover property (@(posedge clk) seq_load_next != 4'd0);
  c_take_dropped :
  cover property (@(posedge clk) seq_too_close != 4'd0 && seq_hold == 4'd0);

endmodule

// NCO increment kept through a search burst
module snp_seq_track_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_smp_boundary,
    input logic        seq_nco_keep,
    input logic        seq_nco_frozen,
    input logic [31:0] seq_nco_inc
);

  a_nco_kept :
  assert property (@(posedge clk) disable iff (!rst_n) seq_nco_keep |=> $stable(seq_nco_inc))
  else $error("snp_seq: NCO increment changed while a search burst holds it");

  a_frozen_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_smp_boundary |=> $stable(
      seq_nco_frozen
  ))
  else $error("snp_seq: NCO hold changed between boundaries");

  c_nco_kept_at_boundary :
  cover property (@(posedge clk) seq_smp_boundary && seq_nco_keep);

endmodule
