// Sequencer formal harness

module snp_seq_formal (
    input logic clk,
    input logic rst_n,
    input logic trx_strobe,
    input logic [11:0] trx_a0_i,
    input logic [11:0] trx_a0_q,
    input logic [11:0] trx_a1_i,
    input logic [11:0] trx_a1_q,
    input logic apb_psel,
    input logic csr_enable,
    input logic csr_srst_req,
    input logic csr_push_req,
    input logic [191:0] csr_push_desc,
    input logic [63:0] cfg_origin,
    input logic [15:0] cfg_timing_d,
    input logic [5:0] cfg_window_adv,
    input logic [11:0] cfg_wake_lead,
    input logic [13:0] cfg_deadline,
    input logic cfg_gating,
    input logic fft_req_ready,
    input logic fft_done_valid,
    input logic fft_done_search,
    input logic fft_done_bank,
    input logic [3:0] fft_done_sym,
    input logic fft_done_overrun,
    input logic [27:0] grid_written,
    input logic [31:0] grid_search_written,
    input logic fe_sym_valid,
    input logic [3:0] fe_sym_index,
    input logic [4:0] fe_sym_gain,
    input logic [3:0] fe_sym_shift0,
    input logic [3:0] fe_sym_shift1,
    input logic eq_job_done,
    input logic [2:0] eq_job_done_ctx,
    input logic eq_job_done_flagged,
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
    input logic eq_idle,
    input logic [31:0] cfg_nco_inc,
    input logic [1:0] cfg_ds_class,
    input logic cfg_trk_freq,
    input logic cfg_trk_sco,
    input logic cfg_trk_timing,
    input logic cfg_trk_ds_class,
    input logic csr_trk_clear,
    input logic [3:0] cfg_search_bursts,
    input logic [20:0] cfg_search_period,
    input logic pss_period_done,
    input logic [3:0] pss_cand_valid,
    input logic [83:0] pss_cand_timing,
    input logic [7:0] pss_cand_root,
    input logic [63:0] pss_cand_cfo,
    input logic [15:0] pss_cand_gen,
    input logic [1:0] pss_best,
    input logic sss_cand_done,
    input logic [1:0] sss_cand_done_cand,
    input logic sss_lead,
    input logic sss_job_done,
    input logic [2:0] sss_job_done_ctx,
    input logic trk_meas_valid,
    input logic [13:0] trk_meas_slot,
    input logic trk_meas_freq,
    input logic trk_meas_sco,
    input logic trk_meas_timing,
    input logic [31:0] trk_freq,
    input logic [31:0] trk_sco,
    input logic [7:0] trk_timing_step,
    input logic [1:0] trk_ds_class,
    input logic cfg_drx_enable,
    input logic [23:0] cfg_drx_sleep_lead,
    input logic [15:0] cfg_drx_lead_fe,
    input logic [15:0] cfg_drx_lead_fft,
    input logic [15:0] cfg_drx_lead_pss,
    input logic [15:0] cfg_drx_lead_trk,
    input logic pss_idle,
    input logic fe_pss_valid,
    input logic sss_idle,
    input logic trk_idle,
    input logic fft_cp_valid,
    input logic fft_out_inverse,
    input logic chest_trk_valid
);

  logic started = 1'b0;
  logic seq_smp_valid;
  logic [47:0] seq_smp_data;
  logic [63:0] seq_smp_index;
  logic seq_smp_sym_start;
  logic [3:0] seq_smp_sym;
  logic [9:0] seq_smp_sym_len;
  logic seq_smp_boundary;
  logic seq_smp_restart;
  logic [9:0] seq_smp_skip;
  logic [31:0] seq_smp_skip_phase;
  logic seq_gain_hold;
  logic seq_commit;
  logic [63:0] seq_count;
  logic seq_push_ack;
  logic [1:0] seq_push_status;
  logic seq_job_valid;
  logic [2:0] seq_job_ctx;
  logic seq_job_bank;
  logic seq_job_late;
  logic [191:0] seq_job_desc;
  logic [11:0] seq_slot_adv;
  logic seq_fft_req_valid;
  logic [15:0] seq_fft_req_start;
  logic seq_fft_req_bank;
  logic [3:0] seq_fft_req_sym;
  logic [4:0] seq_fft_req_gain;
  logic [3:0] seq_fft_req_shift0;
  logic [3:0] seq_fft_req_shift1;
  logic [5:0] seq_fft_req_adv;
  logic seq_fft_req_search;
  logic seq_fft_req_late;
  logic [31:0] seq_fft_req_rot_inc;
  logic [11:0] seq_fft_req_rot_offset;
  logic seq_bank_alloc;
  logic seq_bank_alloc_id;
  logic seq_bank_release;
  logic seq_bank_release_id;
  logic seq_srst;
  logic seq_busy;
  logic [3:0] seq_queue_count;
  logic [2:0] seq_ctx_used;
  logic [1:0] seq_slots;
  logic seq_event_valid;
  logic [3:0] seq_event_code;
  logic [3:0] seq_event_tag;
  logic seq_event_irq;
  logic [9:0] seq_status_set;
  logic seq_gate_fe;
  logic seq_gate_fft;
  logic seq_gate_buf;
  logic seq_gate_grid;
  logic seq_gate_rs;
  logic seq_gate_chest;
  logic seq_gate_eq;
  logic seq_gate_csr;
  logic seq_buf_sleep;
  logic seq_gating;
  logic seq_gate_core;
  logic [6:0] seq_ram_sleep;
  logic seq_asleep;
  logic [31:0] seq_drx_slept;
  logic seq_search_run;
  logic seq_search_burst;
  logic [3:0] seq_search_burst_num;
  logic seq_search_end;
  logic seq_sss_start;
  logic [1:0] seq_sss_cand;
  logic [3:0] seq_sss_gen;
  logic [1:0] seq_sss_root;
  logic seq_sss_bank;
  logic [3:0] seq_sss_slot;
  logic [31:0] seq_sss_timing;
  logic [15:0] seq_sss_cfo;
  logic [5:0] seq_sss_adv;
  logic [13:0] seq_search_status;
  logic [13:0] seq_slot_count;
  logic [31:0] seq_nco_inc;
  logic [15:0] seq_timing_d;
  logic [1:0] seq_ds_class;
  logic [31:0] seq_trk_freq;
  logic [31:0] seq_trk_sco;
  logic [15:0] seq_trk_g;
  logic seq_gate_pss;
  logic seq_gate_sss;
  logic seq_gate_trk;

  // Start in reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // The core clock is the block clock here, the proofs are about its enable
  snp_seq u_seq (
      .clk(clk),
      .clk_core(clk),
      .rst_n(rst_n),
      .test_en(1'b0),
      .trx_strobe(trx_strobe),
      .trx_a0_i(trx_a0_i),
      .trx_a0_q(trx_a0_q),
      .trx_a1_i(trx_a1_i),
      .trx_a1_q(trx_a1_q),
      .apb_psel(apb_psel),
      .csr_enable(csr_enable),
      .csr_srst_req(csr_srst_req),
      .csr_push_req(csr_push_req),
      .csr_push_desc(csr_push_desc),
      .cfg_origin(cfg_origin),
      .cfg_timing_d(cfg_timing_d),
      .cfg_window_adv(cfg_window_adv),
      .cfg_wake_lead(cfg_wake_lead),
      .cfg_deadline(cfg_deadline),
      .cfg_gating(cfg_gating),
      .fft_req_ready(fft_req_ready),
      .fft_done_valid(fft_done_valid),
      .fft_done_search(fft_done_search),
      .fft_done_bank(fft_done_bank),
      .fft_done_sym(fft_done_sym),
      .fft_done_overrun(fft_done_overrun),
      .grid_written(grid_written),
      .grid_search_written(grid_search_written),
      .fe_sym_valid(fe_sym_valid),
      .fe_sym_index(fe_sym_index),
      .fe_sym_gain(fe_sym_gain),
      .fe_sym_shift0(fe_sym_shift0),
      .fe_sym_shift1(fe_sym_shift1),
      .eq_job_done(eq_job_done),
      .eq_job_done_ctx(eq_job_done_ctx),
      .eq_job_done_flagged(eq_job_done_flagged),
      .fe_idle(fe_idle),
      .fe_buf_we(fe_buf_we),
      .fft_idle(fft_idle),
      .fft_out_valid(fft_out_valid),
      .chest_ifft_valid(chest_ifft_valid),
      .grid_idle(grid_idle),
      .chest_grid_req(chest_grid_req),
      .eq_grid_req(eq_grid_req),
      .sss_grid_req(sss_grid_req),
      .rs_idle(rs_idle),
      .chest_rs_start(chest_rs_start),
      .eq_rs_start(eq_rs_start),
      .chest_idle(chest_idle),
      .eq_est_req(eq_est_req),
      .eq_sym_done(eq_sym_done),
      .eq_idle(eq_idle),
      .seq_smp_valid(seq_smp_valid),
      .seq_smp_data(seq_smp_data),
      .seq_smp_index(seq_smp_index),
      .seq_smp_sym_start(seq_smp_sym_start),
      .seq_smp_sym(seq_smp_sym),
      .seq_smp_sym_len(seq_smp_sym_len),
      .seq_smp_boundary(seq_smp_boundary),
      .seq_smp_restart(seq_smp_restart),
      .seq_smp_skip(seq_smp_skip),
      .seq_smp_skip_phase(seq_smp_skip_phase),
      .seq_gain_hold(seq_gain_hold),
      .seq_commit(seq_commit),
      .seq_count(seq_count),
      .seq_push_ack(seq_push_ack),
      .seq_push_status(seq_push_status),
      .seq_job_valid(seq_job_valid),
      .seq_job_ctx(seq_job_ctx),
      .seq_job_bank(seq_job_bank),
      .seq_job_late(seq_job_late),
      .seq_job_desc(seq_job_desc),
      .seq_slot_adv(seq_slot_adv),
      .seq_fft_req_valid(seq_fft_req_valid),
      .seq_fft_req_start(seq_fft_req_start),
      .seq_fft_req_bank(seq_fft_req_bank),
      .seq_fft_req_sym(seq_fft_req_sym),
      .seq_fft_req_gain(seq_fft_req_gain),
      .seq_fft_req_shift0(seq_fft_req_shift0),
      .seq_fft_req_shift1(seq_fft_req_shift1),
      .seq_fft_req_adv(seq_fft_req_adv),
      .seq_fft_req_search(seq_fft_req_search),
      .seq_fft_req_late(seq_fft_req_late),
      .seq_fft_req_rot_inc(seq_fft_req_rot_inc),
      .seq_fft_req_rot_offset(seq_fft_req_rot_offset),
      .seq_bank_alloc(seq_bank_alloc),
      .seq_bank_alloc_id(seq_bank_alloc_id),
      .seq_bank_release(seq_bank_release),
      .seq_bank_release_id(seq_bank_release_id),
      .seq_srst(seq_srst),
      .seq_busy(seq_busy),
      .seq_queue_count(seq_queue_count),
      .seq_ctx_used(seq_ctx_used),
      .seq_slots(seq_slots),
      .seq_event_valid(seq_event_valid),
      .seq_event_code(seq_event_code),
      .seq_event_tag(seq_event_tag),
      .seq_event_irq(seq_event_irq),
      .seq_status_set(seq_status_set),
      .seq_gate_fe(seq_gate_fe),
      .seq_gate_fft(seq_gate_fft),
      .seq_gate_buf(seq_gate_buf),
      .seq_gate_grid(seq_gate_grid),
      .seq_gate_rs(seq_gate_rs),
      .seq_gate_chest(seq_gate_chest),
      .seq_gate_eq(seq_gate_eq),
      .seq_gate_csr(seq_gate_csr),
      .seq_buf_sleep(seq_buf_sleep),
      .seq_gating(seq_gating),
      .seq_gate_core(seq_gate_core),
      .seq_ram_sleep(seq_ram_sleep),
      .seq_asleep(seq_asleep),
      .seq_drx_slept(seq_drx_slept),
      .cfg_drx_enable(cfg_drx_enable),
      .cfg_drx_sleep_lead(cfg_drx_sleep_lead),
      .cfg_drx_lead_fe(cfg_drx_lead_fe),
      .cfg_drx_lead_fft(cfg_drx_lead_fft),
      .cfg_drx_lead_pss(cfg_drx_lead_pss),
      .cfg_drx_lead_trk(cfg_drx_lead_trk),
      .cfg_nco_inc(cfg_nco_inc),
      .cfg_ds_class(cfg_ds_class),
      .cfg_trk_freq(cfg_trk_freq),
      .cfg_trk_sco(cfg_trk_sco),
      .cfg_trk_timing(cfg_trk_timing),
      .cfg_trk_ds_class(cfg_trk_ds_class),
      .csr_trk_clear(csr_trk_clear),
      .cfg_search_bursts(cfg_search_bursts),
      .cfg_search_period(cfg_search_period),
      .pss_period_done(pss_period_done),
      .pss_cand_valid(pss_cand_valid),
      .pss_cand_timing(pss_cand_timing),
      .pss_cand_root(pss_cand_root),
      .pss_cand_cfo(pss_cand_cfo),
      .pss_cand_gen(pss_cand_gen),
      .pss_best(pss_best),
      .sss_cand_done(sss_cand_done),
      .sss_cand_done_cand(sss_cand_done_cand),
      .sss_lead(sss_lead),
      .sss_job_done(sss_job_done),
      .sss_job_done_ctx(sss_job_done_ctx),
      .trk_meas_valid(trk_meas_valid),
      .trk_meas_slot(trk_meas_slot),
      .trk_meas_freq(trk_meas_freq),
      .trk_meas_sco(trk_meas_sco),
      .trk_meas_timing(trk_meas_timing),
      .trk_freq(trk_freq),
      .trk_sco(trk_sco),
      .trk_timing_step(trk_timing_step),
      .trk_ds_class(trk_ds_class),
      .pss_idle(pss_idle),
      .fe_pss_valid(fe_pss_valid),
      .sss_idle(sss_idle),
      .trk_idle(trk_idle),
      .fft_cp_valid(fft_cp_valid),
      .fft_out_inverse(fft_out_inverse),
      .chest_trk_valid(chest_trk_valid),
      .seq_search_run(seq_search_run),
      .seq_search_burst(seq_search_burst),
      .seq_search_burst_num(seq_search_burst_num),
      .seq_search_end(seq_search_end),
      .seq_sss_start(seq_sss_start),
      .seq_sss_cand(seq_sss_cand),
      .seq_sss_gen(seq_sss_gen),
      .seq_sss_root(seq_sss_root),
      .seq_sss_bank(seq_sss_bank),
      .seq_sss_slot(seq_sss_slot),
      .seq_sss_timing(seq_sss_timing),
      .seq_sss_cfo(seq_sss_cfo),
      .seq_sss_adv(seq_sss_adv),
      .seq_search_status(seq_search_status),
      .seq_slot_count(seq_slot_count),
      .seq_nco_inc(seq_nco_inc),
      .seq_timing_d(seq_timing_d),
      .seq_ds_class(seq_ds_class),
      .seq_trk_freq(seq_trk_freq),
      .seq_trk_sco(seq_trk_sco),
      .seq_trk_g(seq_trk_g),
      .seq_gate_pss(seq_gate_pss),
      .seq_gate_sss(seq_gate_sss),
      .seq_gate_trk(seq_gate_trk)
  );

endmodule
