// Clock gate checkers

module snp_seq_gate_sva (
    input logic clk,
    input logic rst_n,
    input logic cfg_gating,
    input logic apb_psel,
    input logic seq_srst,
    input logic seq_commit,
    input logic seq_smp_valid,
    input logic seq_fft_req_valid,
    input logic seq_job_valid,
    input logic seq_bank_alloc,
    input logic seq_bank_release,
    input logic seq_queue_pop,
    input logic seq_head_valid,
    input logic fe_idle,
    input logic fe_buf_we,
    input logic fft_idle,
    input logic fft_out_valid,
    input logic chest_ifft_valid,
    input logic grid_idle,
    input logic chest_grid_req,
    input logic eq_grid_req,
    input logic sss_grid_req,
    input logic rs_idle,
    input logic chest_rs_start,
    input logic eq_rs_start,
    input logic chest_idle,
    input logic eq_est_req,
    input logic eq_sym_done,
    input logic eq_job_done,
    input logic eq_idle,
    input logic seq_gate_fe,
    input logic seq_gate_fft,
    input logic seq_gate_buf,
    input logic seq_gate_grid,
    input logic seq_gate_rs,
    input logic seq_gate_chest,
    input logic seq_gate_eq,
    input logic seq_gate_csr,
    input logic seq_buf_sleep,
    input logic pss_idle,
    input logic fe_pss_valid,
    input logic seq_search_run,
    input logic seq_search_end,
    input logic sss_idle,
    input logic seq_sss_start,
    input logic trk_idle,
    input logic seq_smp_boundary,
    input logic fft_cp_valid,
    input logic fft_out_inverse,
    input logic chest_trk_valid,
    input logic csr_trk_clear,
    input logic seq_gate_pss,
    input logic seq_gate_sss,
    input logic seq_gate_trk,
    input logic csr_push_req,
    input logic seq_asleep,
    input logic seq_drx_hold_fe,
    input logic seq_drx_hold_pss,
    input logic seq_drx_hold_trk,
    input logic seq_jobs_active,
    input logic seq_requests_pending,
    input logic [3:0] seq_queue_count,
    input logic sss_job_done,
    input logic seq_gate_core,
    input logic [1:0] seq_slots,
    input logic [2:0] seq_ctx_used,
    input logic [6:0] seq_ram_sleep,
    input logic seq_track_load,
    input logic trk_meas_valid
);

  logic all_open;
  logic srst_q;
  logic all_open_q;
  logic sleep_allowed_q;

  logic ram_sleep_allowed_q;
  logic gating_q;
  logic ctx_sleep_allowed_q;
  logic core_q;
  logic pop_q;

  assign all_open = seq_gate_fe && seq_gate_fft && seq_gate_buf && seq_gate_grid && seq_gate_rs &&
      seq_gate_chest && seq_gate_eq && seq_gate_csr && seq_gate_pss && seq_gate_sss &&
      seq_gate_trk && seq_gate_core;

  // Keep the previous cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_q          <= 1'b0;
      all_open_q      <= 1'b1;
      sleep_allowed_q <= 1'b0;
      ram_sleep_allowed_q <= 1'b0;
      ctx_sleep_allowed_q <= 1'b0;
      gating_q <= 1'b0;
      core_q <= 1'b0;
      pop_q <= 1'b0;
    end else begin
      core_q <= seq_gate_core;
      pop_q <= seq_queue_pop;
      gating_q <= cfg_gating;
      srst_q          <= seq_srst;
      all_open_q      <= all_open;
      sleep_allowed_q <= cfg_gating && !seq_srst && fft_idle && !seq_fft_req_valid;
      ram_sleep_allowed_q <= cfg_gating && !seq_srst && seq_slots == 2'd0;
      ctx_sleep_allowed_q <= cfg_gating && !seq_srst && seq_slots == 2'd0 && seq_ctx_used == 3'd0;
    end
  end

  // Work in a unit or headed for it opens its gate in the same cycle
  // Samples, search taps and boundaries are no request while DRX holds the unit
  wire fe_work = !fe_idle || seq_smp_valid && !seq_drx_hold_fe;
  wire fft_work = !fft_idle || seq_fft_req_valid || chest_ifft_valid;
  wire buf_work = fft_work || fe_buf_we;
  wire grid_work = !grid_idle || fft_out_valid || chest_grid_req || eq_grid_req || sss_grid_req ||
      seq_bank_alloc || seq_bank_release;
  wire rs_work = !rs_idle || chest_rs_start || eq_rs_start;
  wire chest_work = !chest_idle || seq_job_valid || eq_est_req || eq_sym_done || eq_job_done;
  wire eq_work = !eq_idle || seq_job_valid;
  wire csr_work = apb_psel || seq_commit;
  wire core_work = apb_psel || seq_jobs_active || seq_requests_pending ||
      seq_search_run || seq_queue_count != 4'd0 && !seq_asleep || eq_job_done || sss_job_done;
  wire ram_sleep_any = seq_ram_sleep[1] || seq_ram_sleep[6];
  wire ctx_sleep_any = seq_ram_sleep[2] || seq_ram_sleep[3] || seq_ram_sleep[5];
  wire drx_hold_any = seq_drx_hold_fe || seq_drx_hold_pss || seq_drx_hold_trk;
  wire pss_work = !pss_idle || seq_search_run || seq_search_end ||
      fe_pss_valid && !seq_drx_hold_pss;
  wire sss_work = !sss_idle || seq_job_valid || seq_sss_start || seq_search_end;
  wire trk_work = !trk_idle || seq_smp_boundary && !seq_drx_hold_trk || fft_cp_valid ||
      fft_out_valid && fft_out_inverse || chest_trk_valid || csr_trk_clear;

`ifdef FORMAL
  a_gate_fe :
  assert property (@(posedge clk) !rst_n || !fe_work || seq_gate_fe);

  a_gate_fft :
  assert property (@(posedge clk) !rst_n || !fft_work || seq_gate_fft);

  a_gate_buf :
  assert property (@(posedge clk) !rst_n || !buf_work || seq_gate_buf);

  a_gate_grid :
  assert property (@(posedge clk) !rst_n || !grid_work || seq_gate_grid);

  a_gate_rs :
  assert property (@(posedge clk) !rst_n || !rs_work || seq_gate_rs);

  a_gate_chest :
  assert property (@(posedge clk) !rst_n || !chest_work || seq_gate_chest);

  a_gate_eq :
  assert property (@(posedge clk) !rst_n || !eq_work || seq_gate_eq);

  a_gate_csr :
  assert property (@(posedge clk) !rst_n || !csr_work || seq_gate_csr);

  a_gate_pss :
  assert property (@(posedge clk) !rst_n || !pss_work || seq_gate_pss);

  a_gate_sss :
  assert property (@(posedge clk) !rst_n || !sss_work || seq_gate_sss);

  a_gate_trk :
  assert property (@(posedge clk) !rst_n || !trk_work || seq_gate_trk);

  a_gate_srst_before :
  assert property (@(posedge clk) !rst_n || !(seq_srst && !srst_q) || all_open_q);

  a_gate_srst_during :
  assert property (@(posedge clk) !rst_n || !seq_srst || all_open);

  a_gate_srst_after :
  assert property (@(posedge clk) !rst_n || !(!seq_srst && srst_q) || all_open);

  a_gate_off :
  assert property (@(posedge clk) !rst_n || cfg_gating || all_open);

  a_gate_buf_sleep :
  assert property (@(posedge clk) !rst_n || !seq_buf_sleep || sleep_allowed_q);

  a_seq_pop_from_head :
  assert property (@(posedge clk) !rst_n || !seq_queue_pop || seq_head_valid);

  a_gate_core :
  assert property (@(posedge clk) !rst_n || !core_work || seq_gate_core);

  a_seq_pop_core :
  assert property (@(posedge clk) !rst_n || !seq_queue_pop || core_q && seq_gate_core);

  a_gate_core_after_pop :
  assert property (@(posedge clk) !rst_n || !pop_q || seq_gate_core);

  a_gate_drx_hold :
  assert property (@(posedge clk) !rst_n || !drx_hold_any || gating_q);

  a_gate_ram_sleep :
  assert property (@(posedge clk) !rst_n || !ram_sleep_any || ram_sleep_allowed_q);

  a_gate_ctx_ram_sleep :
  assert property (@(posedge clk) !rst_n || !ctx_sleep_any || ctx_sleep_allowed_q);

  a_gate_commit_loops :
  assert property (@(posedge clk) !rst_n || !seq_commit || seq_track_load && seq_gate_csr);

  a_gate_report_loops :
  assert property (@(posedge clk) !rst_n || !trk_meas_valid || seq_track_load);
`else
  a_gate_fe :
  assert property (@(posedge clk) disable iff (!rst_n) fe_work |-> seq_gate_fe)
  else $error("snp_seq: snp_fe gated with work");

  a_gate_fft :
  assert property (@(posedge clk) disable iff (!rst_n) fft_work |-> seq_gate_fft)
  else $error("snp_seq: snp_fft gated with work");

  a_gate_buf :
  assert property (@(posedge clk) disable iff (!rst_n) buf_work |-> seq_gate_buf)
  else $error("snp_seq: input buffer gated with work");

  a_gate_grid :
  assert property (@(posedge clk) disable iff (!rst_n) grid_work |-> seq_gate_grid)
  else $error("snp_seq: snp_grid gated with work");

  a_gate_rs :
  assert property (@(posedge clk) disable iff (!rst_n) rs_work |-> seq_gate_rs)
  else $error("snp_seq: snp_rs gated with work");

  a_gate_chest :
  assert property (@(posedge clk) disable iff (!rst_n) chest_work |-> seq_gate_chest)
  else $error("snp_seq: snp_chest gated with work");

  a_gate_eq :
  assert property (@(posedge clk) disable iff (!rst_n) eq_work |-> seq_gate_eq)
  else $error("snp_seq: snp_eq gated with work");

  a_gate_csr :
  assert property (@(posedge clk) disable iff (!rst_n) csr_work |-> seq_gate_csr)
  else $error("snp_seq: snp_csr gated with an access or a commit");

  a_gate_pss :
  assert property (@(posedge clk) disable iff (!rst_n) pss_work |-> seq_gate_pss)
  else $error("snp_seq: snp_pss gated with work or a search running");

  a_gate_sss :
  assert property (@(posedge clk) disable iff (!rst_n) sss_work |-> seq_gate_sss)
  else $error("snp_seq: snp_sss gated with work");

  a_gate_trk :
  assert property (@(posedge clk) disable iff (!rst_n) trk_work |-> seq_gate_trk)
  else $error("snp_seq: snp_trk gated with work");

  a_gate_srst_before :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(seq_srst) |-> all_open_q)
  else $error("snp_seq: a gate closed in the cycle before the soft reset");

  a_gate_srst_during :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srst |-> all_open)
  else $error("snp_seq: a gate closed during the soft reset");

  a_gate_srst_after :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(seq_srst) |-> all_open)
  else $error("snp_seq: a gate closed in the cycle after the soft reset");

  a_gate_off :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_gating |-> all_open)
  else $error("snp_seq: a gate closed with gating off");

  a_gate_buf_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) seq_buf_sleep |-> sleep_allowed_q)
  else $error("snp_seq: input buffer asleep with the FFT busy or gating off");

  a_seq_pop_from_head :
  assert property (@(posedge clk) disable iff (!rst_n) seq_queue_pop |-> seq_head_valid)
  else $error("snp_seq: pop of an empty job queue");

  a_gate_core :
  assert property (@(posedge clk) disable iff (!rst_n) core_work |-> seq_gate_core)
  else $error("snp_seq: sequencer core gated with work or an access");

  a_seq_pop_core :
  assert property (@(posedge clk) disable iff (!rst_n) seq_queue_pop |-> core_q && seq_gate_core)
  else $error("snp_seq: queue pop without a clk_core edge at the start and at the end of its cycle");

  a_gate_core_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop_q |-> seq_gate_core)
  else $error("snp_seq: sequencer core gated in the cycle after a queue pop");

  a_gate_drx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) drx_hold_any |-> gating_q)
  else $error("snp_seq: DRX holds a unit after gating was off");

  a_gate_ram_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) ram_sleep_any |-> ram_sleep_allowed_q)
  else $error("snp_seq: grid or trk RAM asleep with a slot in flight or gating off");

  a_gate_ctx_ram_sleep :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_sleep_any |-> ctx_sleep_allowed_q)
  else $error("snp_seq: chest, eq or sss RAM asleep with a job context in use");

  a_gate_commit_loops :
  assert property (@(posedge clk) disable iff (!rst_n) seq_commit |-> seq_track_load && seq_gate_csr)
  else $error("snp_seq: loop or shadow registers gated in a boundary commit");

  a_gate_report_loops :
  assert property (@(posedge clk) disable iff (!rst_n) trk_meas_valid |-> seq_track_load)
  else $error("snp_seq: loop report of snp_trk met a closed snp_seq_track gate");
`endif

endmodule
