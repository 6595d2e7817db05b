// Sinope-RX top level

module snp_top (
    input wire clk,
    input wire rst_n,
    input wire test_en,
    input wire trx_strobe,
    input wire [11:0] trx_a0_i,
    input wire [11:0] trx_a0_q,
    input wire [11:0] trx_a1_i,
    input wire [11:0] trx_a1_q,
    output wire [4:0] trx_gain,
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pwrite,
    input wire [11:0] apb_paddr,
    input wire [31:0] apb_pwdata,
    input wire [3:0] apb_pstrb,
    input wire [2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire apb_pready,
    output wire apb_pslverr,
    output wire axis_tvalid,
    input wire axis_tready,
    output wire [63:0] axis_tdata,
    output wire [7:0] axis_tkeep,
    output wire [3:0] axis_tid,
    output wire [15:0] axis_tuser,
    output wire axis_tlast,
    output wire irq
);

  `include "snp_defs.vh"

  // Reset and gated clocks
  wire         top_rst_n;
  wire         top_clk_fe;
  wire         top_clk_fft;
  wire         top_clk_buf;
  wire         top_clk_grid;
  wire         top_clk_rs;
  wire         top_clk_chest;
  wire         top_clk_eq;
  wire         top_clk_csr;
  wire         top_clk_pss;
  wire         top_clk_sss;
  wire         top_clk_trk;
  wire         top_clk_core;

  // Unit outputs
  wire         seq_smp_valid;
  wire [ 47:0] seq_smp_data;
  wire [ 63:0] seq_smp_index;
  wire         seq_smp_sym_start;
  wire [  3:0] seq_smp_sym;
  wire [  9:0] seq_smp_sym_len;
  wire         seq_smp_boundary;
  wire         seq_smp_restart;
  wire [  9:0] seq_smp_skip;
  wire [ 31:0] seq_smp_skip_phase;
  wire         seq_gain_hold;
  wire         seq_commit;
  wire [ 63:0] seq_count;
  wire         seq_push_ack;
  wire [  1:0] seq_push_status;
  wire         seq_job_valid;
  wire [  2:0] seq_job_ctx;
  wire         seq_job_bank;
  wire         seq_job_late;
  wire [191:0] seq_job_desc;
  wire [ 11:0] seq_slot_adv;
  wire         seq_fft_req_valid;
  wire [ 15:0] seq_fft_req_start;
  wire         seq_fft_req_bank;
  wire [  3:0] seq_fft_req_sym;
  wire [  4:0] seq_fft_req_gain;
  wire [  3:0] seq_fft_req_shift0;
  wire [  3:0] seq_fft_req_shift1;
  wire [  5:0] seq_fft_req_adv;
  wire         seq_fft_req_search;
  wire         seq_fft_req_late;
  wire [ 31:0] seq_fft_req_rot_inc;
  wire [ 11:0] seq_fft_req_rot_offset;
  wire         seq_grid_ramp_valid;
  wire         seq_grid_ramp_bank;
  wire [  3:0] seq_grid_ramp_sym;
  wire [ 21:0] seq_grid_ramp_delay;
  wire [ 21:0] grid_trk_ramp;
  wire         seq_bank_alloc;
  wire         seq_bank_alloc_id;
  wire         seq_bank_release;
  wire         seq_bank_release_id;
  wire         seq_srst;
  wire         seq_srst_fe;
  wire         seq_srst_fft;
  wire         seq_srst_grid;
  wire         seq_srst_rs;
  wire         seq_srst_chest;
  wire         seq_srst_eq;
  wire         seq_srst_pss;
  wire         seq_srst_sss;
  wire         seq_srst_trk;
  wire         seq_busy;
  wire [  3:0] seq_queue_count;
  wire [  2:0] seq_ctx_used;
  wire [  1:0] seq_slots;
  wire         seq_event_valid;
  wire [  3:0] seq_event_code;
  wire [  3:0] seq_event_tag;
  wire         seq_event_irq;
  wire [  9:0] seq_status_set;
  wire         seq_gate_fe;
  wire         seq_gate_fft;
  wire         seq_gate_buf;
  wire         seq_gate_grid;
  wire         seq_gate_rs;
  wire         seq_gate_chest;
  wire         seq_gate_eq;
  wire         seq_gate_csr;
  wire         seq_buf_sleep;
  wire         seq_gate_core;
  wire [  6:0] seq_ram_sleep;
  wire         seq_asleep;
  wire [ 31:0] seq_drx_slept;
  wire         cfg_drx_enable;
  wire [ 23:0] cfg_drx_sleep_lead;
  wire [ 15:0] cfg_drx_lead_fe;
  wire [ 15:0] cfg_drx_lead_fft;
  wire [ 15:0] cfg_drx_lead_pss;
  wire [ 15:0] cfg_drx_lead_trk;
  wire         seq_gating;
  wire         csr_push_req;
  wire [191:0] csr_push_desc;
  wire         csr_enable;
  wire         csr_srst_req;
  wire [  3:0] cfg_dc_shift;
  wire [  4:0] cfg_iq_step;
  wire         cfg_iq_enable;
  wire         cfg_iq_freeze;
  wire         cfg_agc_enable;
  wire [  4:0] cfg_agc_manual;
  wire [  5:0] cfg_agc_target;
  wire [  3:0] cfg_agc_hyst;
  wire [  4:0] cfg_agc_min;
  wire [  4:0] cfg_agc_max;
  wire [  7:0] cfg_agc_latency;
  wire [ 31:0] cfg_nco_inc;
  wire [ 31:0] cfg_carrier_inc;
  wire [  9:0] cfg_cell_id;
  wire [  8:0] cfg_crb_offset;
  wire [  5:0] cfg_window_adv;
  wire [ 15:0] cfg_timing_d;
  wire [ 63:0] cfg_origin;
  wire [ 11:0] cfg_wake_lead;
  wire [ 13:0] cfg_deadline;
  wire [  1:0] cfg_ds_class;
  wire [  1:0] cfg_snr_class;
  wire [  7:0] cfg_llr_scale;
  wire         cfg_gating;
  wire         fe_buf_we;
  wire [ 10:0] fe_buf_addr;
  wire [ 63:0] fe_buf_wdata;
  wire         fe_pss_valid;
  wire [ 63:0] fe_pss_data;
  wire         fe_sym_valid;
  wire [  3:0] fe_sym_index;
  wire [  4:0] fe_sym_gain;
  wire [  3:0] fe_sym_shift0;
  wire [  3:0] fe_sym_shift1;
  wire [  5:0] fe_agc_level;
  wire         fe_idle;
  wire         fft_req_ready;
  wire         fft_ifft_ready;
  wire         fft_out_valid;
  wire [  8:0] fft_out_bin;
  wire         fft_out_ant;
  wire [ 15:0] fft_out_re;
  wire [ 15:0] fft_out_im;
  wire [  5:0] fft_out_exp;
  wire         fft_out_bank;
  wire [  3:0] fft_out_sym;
  wire [  4:0] fft_out_gain;
  wire         fft_out_overrun;
  wire         fft_out_inverse;
  wire         fft_out_last;
  wire         fft_done_valid;
  wire         fft_done_search;
  wire         fft_out_search;
  wire         fft_done_bank;
  wire [  3:0] fft_done_sym;
  wire         fft_done_overrun;
  wire         fft_cp_valid;
  wire [  3:0] fft_cp_sym;
  wire         fft_cp_bank;
  wire [ 39:0] fft_cp_re;
  wire [ 39:0] fft_cp_im;
  wire         fft_idle;
  wire [ 27:0] grid_written;
  wire [ 31:0] grid_search_written;
  wire [ 27:0] grid_overrun;
  wire         grid_idle;
  wire         grid_chest_gnt;
  wire         grid_chest_rvalid;
  wire [ 63:0] grid_chest_rdata;
  wire [  5:0] grid_chest_rexp0;
  wire [  5:0] grid_chest_rexp1;
  wire         grid_chest_rflag;
  wire         grid_sss_gnt;
  wire         grid_sss_rvalid;
  wire [ 63:0] grid_sss_rdata;
  wire [  5:0] grid_sss_rexp0;
  wire [  5:0] grid_sss_rexp1;
  wire         grid_sss_rflag;
  wire         grid_eq_gnt;
  wire         grid_eq_rvalid;
  wire [ 63:0] grid_eq_rdata;
  wire [  5:0] grid_eq_rexp0;
  wire [  5:0] grid_eq_rexp1;
  wire         grid_eq_rflag;
  wire         rs_dmrs_valid;
  wire [  8:0] rs_dmrs_sc;
  wire [  1:0] rs_dmrs_ref;
  wire         rs_dmrs_kprime;
  wire         rs_dmrs_last;
  wire         rs_data_valid;
  wire [  8:0] rs_data_sc;
  wire         rs_data_last;
  wire         rs_data_empty;
  wire         rs_idle;
  wire         chest_grid_req;
  wire         chest_grid_bank;
  wire [  3:0] chest_grid_sym;
  wire [  8:0] chest_grid_sc;
  wire         chest_rs_start;
  wire [191:0] chest_rs_desc;
  wire [  3:0] chest_rs_sym;
  wire         chest_rs_second;
  wire         chest_rs_ready;
  wire         chest_est_rvalid;
  wire [127:0] chest_est_rdata;
  wire [ 23:0] chest_est_noise;
  wire [ 83:0] chest_est_ready;
  wire [ 83:0] chest_est_early;
  wire [  8:0] chest_est_fill;
  wire [ 35:0] chest_ctx_exp;
  wire         chest_idle;
  wire         eq_grid_req;
  wire         eq_grid_bank;
  wire [  3:0] eq_grid_sym;
  wire [  8:0] eq_grid_sc;
  wire         eq_rs_start;
  wire [191:0] eq_rs_desc;
  wire [  3:0] eq_rs_sym;
  wire         eq_rs_ready;
  wire         eq_est_req;
  wire [  2:0] eq_est_ctx;
  wire [  3:0] eq_est_sym;
  wire [  8:0] eq_est_sc;
  wire         eq_sym_done;
  wire [  2:0] eq_sym_done_ctx;
  wire [  3:0] eq_sym_done_sym;
  wire         eq_job_done;
  wire [  2:0] eq_job_done_ctx;
  wire         eq_job_done_flagged;
  wire         eq_closing;
  wire         eq_idle;
  wire [  4:0] fe_gain;
  wire         chest_ifft_valid;
  wire [ 63:0] chest_ifft_data;
  wire         chest_ifft_last;
  wire         chest_trk_valid;
  wire         chest_trk_bank;
  wire [  3:0] chest_trk_sym;
  wire [  5:0] chest_trk_exp;
  wire [ 31:0] chest_trk_freq_re;
  wire [ 31:0] chest_trk_freq_im;
  wire [  3:0] chest_trk_freq_delta;
  wire [ 31:0] chest_trk_time_re;
  wire [ 31:0] chest_trk_time_im;
  wire         chest_trk_time_valid;
  wire [  3:0] chest_trk_time_dist;
  wire [ 23:0] chest_trk_noise;

  // Search, tracking and measurement nets
  wire         seq_search_run;
  wire         seq_search_burst;
  wire [  3:0] seq_search_burst_num;
  wire         seq_search_end;
  wire         seq_sss_start;
  wire [  1:0] seq_sss_cand;
  wire [  3:0] seq_sss_gen;
  wire [  1:0] seq_sss_root;
  wire         seq_sss_bank;
  wire [  3:0] seq_sss_slot;
  wire [ 31:0] seq_sss_timing;
  wire [ 15:0] seq_sss_cfo;
  wire [  5:0] seq_sss_adv;
  wire [ 13:0] seq_search_status;
  wire [ 13:0] seq_slot_count;
  wire [ 31:0] seq_nco_inc;
  wire [ 15:0] seq_timing_d;
  wire [  1:0] seq_ds_class;
  wire [ 31:0] seq_trk_freq;
  wire [ 31:0] seq_trk_sco;
  wire [ 15:0] seq_trk_g;
  wire         seq_gate_pss;
  wire         seq_gate_sss;
  wire         seq_gate_trk;
  wire [  7:0] cfg_search_threshold;
  wire [  7:0] cfg_search_margin;
  wire [  3:0] cfg_search_bursts;
  wire [ 20:0] cfg_search_period;
  wire         cfg_trk_freq;
  wire         cfg_trk_sco;
  wire         cfg_trk_timing;
  wire         cfg_trk_ds_class;
  wire         cfg_trk_record;
  wire [ 23:0] cfg_trk_gains;
  wire         csr_trk_clear;
  wire [  3:0] pss_cand_valid;
  wire [ 83:0] pss_cand_timing;
  wire [  7:0] pss_cand_root;
  wire [ 63:0] pss_cand_cfo;
  wire [ 63:0] pss_cand_metric;
  wire [ 15:0] pss_cand_gen;
  wire [  3:0] pss_cand_fresh;
  wire [  1:0] pss_best;
  wire         pss_period_done;
  wire         pss_idle;
  wire         sss_grid_req;
  wire         sss_grid_search;
  wire         sss_grid_bank;
  wire [  3:0] sss_grid_sym;
  wire [  8:0] sss_grid_sc;
  wire         sss_cand_done;
  wire [  1:0] sss_cand_done_cand;
  wire         sss_lead;
  wire         sss_meas_valid;
  wire [127:0] sss_meas_data;
  wire         sss_job_done;
  wire [  2:0] sss_job_done_ctx;
  wire         sss_idle;
  wire         trk_meas_valid;
  wire [ 13:0] trk_meas_slot;
  wire         trk_meas_freq;
  wire         trk_meas_sco;
  wire         trk_meas_timing;
  wire [ 31:0] trk_freq;
  wire [ 31:0] trk_sco;
  wire [  7:0] trk_timing_step;
  wire [  1:0] trk_ds_class;
  wire         trk_rec_valid;
  wire [127:0] trk_rec_data;
  wire         trk_close_due;
  wire         trk_idle;
  wire         top_gate_trk;

  snp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (top_rst_n)
  );

  snp_clk_gate u_gate_fe (
      .clk    (clk),
      .en     (seq_gate_fe),
      .test_en(test_en),
      .gclk   (top_clk_fe)
  );

  snp_clk_gate u_gate_fft (
      .clk    (clk),
      .en     (seq_gate_fft),
      .test_en(test_en),
      .gclk   (top_clk_fft)
  );

  snp_clk_gate u_gate_buf (
      .clk    (clk),
      .en     (seq_gate_buf),
      .test_en(test_en),
      .gclk   (top_clk_buf)
  );

  snp_clk_gate u_gate_grid (
      .clk    (clk),
      .en     (seq_gate_grid),
      .test_en(test_en),
      .gclk   (top_clk_grid)
  );

  snp_clk_gate u_gate_rs (
      .clk    (clk),
      .en     (seq_gate_rs),
      .test_en(test_en),
      .gclk   (top_clk_rs)
  );

  snp_clk_gate u_gate_chest (
      .clk    (clk),
      .en     (seq_gate_chest),
      .test_en(test_en),
      .gclk   (top_clk_chest)
  );

  snp_clk_gate u_gate_eq (
      .clk    (clk),
      .en     (seq_gate_eq),
      .test_en(test_en),
      .gclk   (top_clk_eq)
  );

  snp_clk_gate u_gate_csr (
      .clk    (clk),
      .en     (seq_gate_csr),
      .test_en(test_en),
      .gclk   (top_clk_csr)
  );

  snp_clk_gate u_gate_pss (
      .clk    (clk),
      .en     (seq_gate_pss),
      .test_en(test_en),
      .gclk   (top_clk_pss)
  );

  snp_clk_gate u_gate_sss (
      .clk    (clk),
      .en     (seq_gate_sss),
      .test_en(test_en),
      .gclk   (top_clk_sss)
  );

  // Open snp_trk for every boundary, also in DRX sleep, because its slot
  // reference, D samples and frequency edges advance at each one
  assign top_gate_trk = seq_gate_trk || seq_smp_boundary || trk_close_due;

  snp_clk_gate u_gate_trk (
      .clk    (clk),
      .en     (top_gate_trk),
      .test_en(test_en),
      .gclk   (top_clk_trk)
  );

  snp_clk_gate u_gate_core (
      .clk    (clk),
      .en     (seq_gate_core),
      .test_en(test_en),
      .gclk   (top_clk_core)
  );

  snp_seq u_seq (
      .clk(clk),
      .clk_core(top_clk_core),
      .rst_n(top_rst_n),
      .test_en(test_en),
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
      .cfg_nco_inc(cfg_nco_inc),
      .cfg_ds_class(cfg_ds_class),
      .cfg_trk_freq(cfg_trk_freq),
      .cfg_trk_sco(cfg_trk_sco),
      .cfg_trk_timing(cfg_trk_timing),
      .cfg_trk_ds_class(cfg_trk_ds_class),
      .csr_trk_clear(csr_trk_clear),
      .cfg_search_bursts(cfg_search_bursts),
      .cfg_search_period(cfg_search_period),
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
      .fft_req_ready(fft_req_ready),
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
      .seq_grid_ramp_valid(seq_grid_ramp_valid),
      .seq_grid_ramp_bank(seq_grid_ramp_bank),
      .seq_grid_ramp_sym(seq_grid_ramp_sym),
      .seq_grid_ramp_delay(seq_grid_ramp_delay),
      .fft_done_valid(fft_done_valid),
      .fft_done_search(fft_done_search),
      .fft_done_bank(fft_done_bank),
      .fft_done_sym(fft_done_sym),
      .fft_done_overrun(fft_done_overrun),
      .seq_bank_alloc(seq_bank_alloc),
      .seq_bank_alloc_id(seq_bank_alloc_id),
      .seq_bank_release(seq_bank_release),
      .seq_bank_release_id(seq_bank_release_id),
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
      .seq_search_run(seq_search_run),
      .seq_search_burst(seq_search_burst),
      .seq_search_burst_num(seq_search_burst_num),
      .seq_search_end(seq_search_end),
      .pss_period_done(pss_period_done),
      .pss_cand_valid(pss_cand_valid),
      .pss_cand_timing(pss_cand_timing),
      .pss_cand_root(pss_cand_root),
      .pss_cand_cfo(pss_cand_cfo),
      .pss_cand_gen(pss_cand_gen),
      .pss_best(pss_best),
      .seq_sss_start(seq_sss_start),
      .seq_sss_cand(seq_sss_cand),
      .seq_sss_gen(seq_sss_gen),
      .seq_sss_root(seq_sss_root),
      .seq_sss_bank(seq_sss_bank),
      .seq_sss_slot(seq_sss_slot),
      .seq_sss_timing(seq_sss_timing),
      .seq_sss_cfo(seq_sss_cfo),
      .seq_sss_adv(seq_sss_adv),
      .sss_cand_done(sss_cand_done),
      .sss_cand_done_cand(sss_cand_done_cand),
      .sss_lead(sss_lead),
      .sss_job_done(sss_job_done),
      .sss_job_done_ctx(sss_job_done_ctx),
      .seq_search_status(seq_search_status),
      .seq_slot_count(seq_slot_count),
      .trk_meas_valid(trk_meas_valid),
      .trk_meas_slot(trk_meas_slot),
      .trk_meas_freq(trk_meas_freq),
      .trk_meas_sco(trk_meas_sco),
      .trk_meas_timing(trk_meas_timing),
      .trk_freq(trk_freq),
      .trk_sco(trk_sco),
      .trk_timing_step(trk_timing_step),
      .trk_ds_class(trk_ds_class),
      .seq_nco_inc(seq_nco_inc),
      .seq_timing_d(seq_timing_d),
      .seq_ds_class(seq_ds_class),
      .seq_trk_freq(seq_trk_freq),
      .seq_trk_sco(seq_trk_sco),
      .seq_trk_g(seq_trk_g),
      .seq_srst(seq_srst),
      .seq_srst_fe(seq_srst_fe),
      .seq_srst_fft(seq_srst_fft),
      .seq_srst_grid(seq_srst_grid),
      .seq_srst_rs(seq_srst_rs),
      .seq_srst_chest(seq_srst_chest),
      .seq_srst_eq(seq_srst_eq),
      .seq_srst_pss(seq_srst_pss),
      .seq_srst_sss(seq_srst_sss),
      .seq_srst_trk(seq_srst_trk),
      .seq_busy(seq_busy),
      .seq_queue_count(seq_queue_count),
      .seq_ctx_used(seq_ctx_used),
      .seq_slots(seq_slots),
      .seq_event_valid(seq_event_valid),
      .seq_event_code(seq_event_code),
      .seq_event_tag(seq_event_tag),
      .seq_event_irq(seq_event_irq),
      .seq_status_set(seq_status_set),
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
      .pss_idle(pss_idle),
      .fe_pss_valid(fe_pss_valid),
      .sss_idle(sss_idle),
      .trk_idle(trk_idle),
      .fft_cp_valid(fft_cp_valid),
      .fft_out_inverse(fft_out_inverse),
      .chest_trk_valid(chest_trk_valid),
      .seq_gate_pss(seq_gate_pss),
      .seq_gate_sss(seq_gate_sss),
      .seq_gate_trk(seq_gate_trk),
      .seq_gate_fe(seq_gate_fe),
      .seq_gate_fft(seq_gate_fft),
      .seq_gate_buf(seq_gate_buf),
      .seq_gate_grid(seq_gate_grid),
      .seq_gate_rs(seq_gate_rs),
      .seq_gate_chest(seq_gate_chest),
      .seq_gate_eq(seq_gate_eq),
      .seq_gate_csr(seq_gate_csr),
      .seq_gate_core(seq_gate_core),
      .seq_buf_sleep(seq_buf_sleep),
      .seq_ram_sleep(seq_ram_sleep),
      .seq_gating(seq_gating),
      .seq_asleep(seq_asleep),
      .seq_drx_slept(seq_drx_slept),
      .cfg_drx_enable(cfg_drx_enable),
      .cfg_drx_sleep_lead(cfg_drx_sleep_lead),
      .cfg_drx_lead_fe(cfg_drx_lead_fe),
      .cfg_drx_lead_fft(cfg_drx_lead_fft),
      .cfg_drx_lead_pss(cfg_drx_lead_pss),
      .cfg_drx_lead_trk(cfg_drx_lead_trk)
  );

  snp_csr u_csr (
      .clk(clk),
      .csr_gclk(top_clk_csr),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .seq_gate_csr(seq_gate_csr),
      .seq_gate_core(seq_gate_core),
      .seq_commit(seq_commit),
      .seq_srst(seq_srst),
      .seq_count(seq_count),
      .seq_busy(seq_busy),
      .seq_queue_count(seq_queue_count),
      .seq_ctx_used(seq_ctx_used),
      .seq_slots(seq_slots),
      .seq_event_valid(seq_event_valid),
      .seq_event_code(seq_event_code),
      .seq_event_tag(seq_event_tag),
      .seq_event_irq(seq_event_irq),
      .seq_status_set(seq_status_set),
      .seq_push_ack(seq_push_ack),
      .seq_push_status(seq_push_status),
      .eq_closing(eq_closing),
      .fe_gain(fe_gain),
      .fe_agc_level(fe_agc_level),
      .seq_search_status(seq_search_status),
      .seq_trk_freq(seq_trk_freq),
      .seq_trk_sco(seq_trk_sco),
      .seq_trk_g(seq_trk_g),
      .sss_meas_valid(sss_meas_valid),
      .sss_meas_data(sss_meas_data),
      .trk_rec_valid(trk_rec_valid),
      .trk_rec_data(trk_rec_data),
      .csr_push_req(csr_push_req),
      .csr_push_desc(csr_push_desc),
      .csr_enable(csr_enable),
      .csr_srst_req(csr_srst_req),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_iq_step(cfg_iq_step),
      .cfg_iq_enable(cfg_iq_enable),
      .cfg_iq_freeze(cfg_iq_freeze),
      .cfg_agc_enable(cfg_agc_enable),
      .cfg_agc_manual(cfg_agc_manual),
      .cfg_agc_target(cfg_agc_target),
      .cfg_agc_hyst(cfg_agc_hyst),
      .cfg_agc_min(cfg_agc_min),
      .cfg_agc_max(cfg_agc_max),
      .cfg_agc_latency(cfg_agc_latency),
      .cfg_nco_inc(cfg_nco_inc),
      .cfg_carrier_inc(cfg_carrier_inc),
      .cfg_cell_id(cfg_cell_id),
      .cfg_crb_offset(cfg_crb_offset),
      .cfg_window_adv(cfg_window_adv),
      .cfg_timing_d(cfg_timing_d),
      .cfg_origin(cfg_origin),
      .cfg_wake_lead(cfg_wake_lead),
      .cfg_deadline(cfg_deadline),
      .cfg_ds_class(cfg_ds_class),
      .cfg_snr_class(cfg_snr_class),
      .cfg_llr_scale(cfg_llr_scale),
      .cfg_gating(cfg_gating),
      .cfg_search_threshold(cfg_search_threshold),
      .cfg_search_margin(cfg_search_margin),
      .cfg_search_bursts(cfg_search_bursts),
      .cfg_search_period(cfg_search_period),
      .cfg_trk_freq(cfg_trk_freq),
      .cfg_trk_sco(cfg_trk_sco),
      .cfg_trk_timing(cfg_trk_timing),
      .cfg_trk_ds_class(cfg_trk_ds_class),
      .cfg_trk_record(cfg_trk_record),
      .cfg_trk_gains(cfg_trk_gains),
      .csr_trk_clear(csr_trk_clear),
      .seq_asleep(seq_asleep),
      .seq_drx_slept(seq_drx_slept),
      .cfg_drx_enable(cfg_drx_enable),
      .cfg_drx_sleep_lead(cfg_drx_sleep_lead),
      .cfg_drx_lead_fe(cfg_drx_lead_fe),
      .cfg_drx_lead_fft(cfg_drx_lead_fft),
      .cfg_drx_lead_pss(cfg_drx_lead_pss),
      .cfg_drx_lead_trk(cfg_drx_lead_trk)
  );

  snp_fe u_fe (
      .clk(top_clk_fe),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_fe),
      .seq_smp_valid(seq_smp_valid),
      .seq_smp_data(seq_smp_data),
      .seq_smp_index(seq_smp_index),
      .seq_smp_sym_start(seq_smp_sym_start),
      .seq_smp_sym(seq_smp_sym),
      .seq_smp_sym_len(seq_smp_sym_len),
      .seq_smp_boundary(seq_smp_boundary),
      .seq_smp_skip(seq_smp_skip),
      .seq_smp_skip_phase(seq_smp_skip_phase),
      .seq_gain_hold(seq_gain_hold),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_iq_step(cfg_iq_step),
      .cfg_iq_enable(cfg_iq_enable),
      .cfg_iq_freeze(cfg_iq_freeze),
      .cfg_agc_enable(cfg_agc_enable),
      .cfg_agc_manual(cfg_agc_manual),
      .cfg_agc_target(cfg_agc_target),
      .cfg_agc_hyst(cfg_agc_hyst),
      .cfg_agc_min(cfg_agc_min),
      .cfg_agc_max(cfg_agc_max),
      .cfg_agc_latency(cfg_agc_latency),
      .cfg_nco_inc(seq_nco_inc),
      .fe_buf_we(fe_buf_we),
      .fe_buf_addr(fe_buf_addr),
      .fe_buf_wdata(fe_buf_wdata),
      .fe_pss_valid(fe_pss_valid),
      .fe_pss_data(fe_pss_data),
      .fe_sym_valid(fe_sym_valid),
      .fe_sym_index(fe_sym_index),
      .fe_sym_gain(fe_sym_gain),
      .fe_sym_shift0(fe_sym_shift0),
      .fe_sym_shift1(fe_sym_shift1),
      .fe_gain(fe_gain),
      .fe_agc_level(fe_agc_level),
      .fe_idle(fe_idle)
  );

  snp_fft u_fft (
      .clk(top_clk_fft),
      .clk_buf(top_clk_buf),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_fft),
      .seq_count(seq_count),
      .seq_buf_sleep(seq_buf_sleep),
      .fe_buf_we(fe_buf_we),
      .fe_buf_addr(fe_buf_addr),
      .fe_buf_wdata(fe_buf_wdata),
      .seq_fft_req_valid(seq_fft_req_valid),
      .fft_req_ready(fft_req_ready),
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
      .chest_ifft_valid(chest_ifft_valid),
      .fft_ifft_ready(fft_ifft_ready),
      .chest_ifft_data(chest_ifft_data),
      .chest_ifft_last(chest_ifft_last),
      .fft_out_valid(fft_out_valid),
      .fft_out_bin(fft_out_bin),
      .fft_out_ant(fft_out_ant),
      .fft_out_re(fft_out_re),
      .fft_out_im(fft_out_im),
      .fft_out_exp(fft_out_exp),
      .fft_out_bank(fft_out_bank),
      .fft_out_sym(fft_out_sym),
      .fft_out_gain(fft_out_gain),
      .fft_out_overrun(fft_out_overrun),
      .fft_out_inverse(fft_out_inverse),
      .fft_out_last(fft_out_last),
      .fft_out_search(fft_out_search),
      .fft_done_valid(fft_done_valid),
      .fft_done_search(fft_done_search),
      .fft_done_bank(fft_done_bank),
      .fft_done_sym(fft_done_sym),
      .fft_done_overrun(fft_done_overrun),
      .fft_cp_valid(fft_cp_valid),
      .fft_cp_sym(fft_cp_sym),
      .fft_cp_bank(fft_cp_bank),
      .fft_cp_re(fft_cp_re),
      .fft_cp_im(fft_cp_im),
      .fft_idle(fft_idle)
  );

  snp_grid u_grid (
      .clk(top_clk_grid),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_grid),
      .seq_ram_sleep_grid(seq_ram_sleep[SNP_RAM_GRID]),
      .cfg_carrier_inc(cfg_carrier_inc),
      .seq_gating(seq_gating),
      .fft_out_valid(fft_out_valid),
      .fft_out_bin(fft_out_bin),
      .fft_out_ant(fft_out_ant),
      .fft_out_re(fft_out_re),
      .fft_out_im(fft_out_im),
      .fft_out_exp(fft_out_exp),
      .fft_out_bank(fft_out_bank),
      .fft_out_sym(fft_out_sym),
      .fft_out_gain(fft_out_gain),
      .fft_out_overrun(fft_out_overrun),
      .fft_out_inverse(fft_out_inverse),
      .fft_out_last(fft_out_last),
      .fft_out_search(fft_out_search),
      .seq_bank_alloc(seq_bank_alloc),
      .seq_bank_alloc_id(seq_bank_alloc_id),
      .seq_bank_release(seq_bank_release),
      .seq_bank_release_id(seq_bank_release_id),
      .seq_grid_ramp_valid(seq_grid_ramp_valid),
      .seq_grid_ramp_bank(seq_grid_ramp_bank),
      .seq_grid_ramp_sym(seq_grid_ramp_sym),
      .seq_grid_ramp_delay(seq_grid_ramp_delay),
      .chest_trk_bank(chest_trk_bank),
      .chest_trk_sym(chest_trk_sym),
      .grid_trk_ramp(grid_trk_ramp),
      .grid_written(grid_written),
      .grid_search_written(grid_search_written),
      .grid_overrun(grid_overrun),
      .grid_idle(grid_idle),
      .chest_grid_req(chest_grid_req),
      .chest_grid_bank(chest_grid_bank),
      .chest_grid_sym(chest_grid_sym),
      .chest_grid_sc(chest_grid_sc),
      .grid_chest_gnt(grid_chest_gnt),
      .grid_chest_rvalid(grid_chest_rvalid),
      .grid_chest_rdata(grid_chest_rdata),
      .grid_chest_rexp0(grid_chest_rexp0),
      .grid_chest_rexp1(grid_chest_rexp1),
      .grid_chest_rflag(grid_chest_rflag),
      .sss_grid_req(sss_grid_req),
      .sss_grid_search(sss_grid_search),
      .sss_grid_bank(sss_grid_bank),
      .sss_grid_sym(sss_grid_sym),
      .sss_grid_sc(sss_grid_sc),
      .grid_sss_gnt(grid_sss_gnt),
      .grid_sss_rvalid(grid_sss_rvalid),
      .grid_sss_rdata(grid_sss_rdata),
      .grid_sss_rexp0(grid_sss_rexp0),
      .grid_sss_rexp1(grid_sss_rexp1),
      .grid_sss_rflag(grid_sss_rflag),
      .eq_grid_req(eq_grid_req),
      .eq_grid_bank(eq_grid_bank),
      .eq_grid_sym(eq_grid_sym),
      .eq_grid_sc(eq_grid_sc),
      .grid_eq_gnt(grid_eq_gnt),
      .grid_eq_rvalid(grid_eq_rvalid),
      .grid_eq_rdata(grid_eq_rdata),
      .grid_eq_rexp0(grid_eq_rexp0),
      .grid_eq_rexp1(grid_eq_rexp1),
      .grid_eq_rflag(grid_eq_rflag)
  );

  snp_rs u_rs (
      .clk(top_clk_rs),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_rs),
      .cfg_cell_id(cfg_cell_id),
      .cfg_crb_offset(cfg_crb_offset),
      .chest_rs_start(chest_rs_start),
      .chest_rs_desc(chest_rs_desc),
      .chest_rs_sym(chest_rs_sym),
      .chest_rs_second(chest_rs_second),
      .rs_dmrs_valid(rs_dmrs_valid),
      .chest_rs_ready(chest_rs_ready),
      .rs_dmrs_sc(rs_dmrs_sc),
      .rs_dmrs_ref(rs_dmrs_ref),
      .rs_dmrs_kprime(rs_dmrs_kprime),
      .rs_dmrs_last(rs_dmrs_last),
      .eq_rs_start(eq_rs_start),
      .eq_rs_desc(eq_rs_desc),
      .eq_rs_sym(eq_rs_sym),
      .rs_data_valid(rs_data_valid),
      .eq_rs_ready(eq_rs_ready),
      .rs_data_sc(rs_data_sc),
      .rs_data_last(rs_data_last),
      .rs_data_empty(rs_data_empty),
      .rs_idle(rs_idle)
  );

  snp_chest u_chest (
      .clk(top_clk_chest),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_chest),
      .seq_ram_sleep_chest(seq_ram_sleep[SNP_RAM_CHEST]),
      .seq_job_valid(seq_job_valid),
      .seq_job_ctx(seq_job_ctx),
      .seq_job_bank(seq_job_bank),
      .seq_job_late(seq_job_late),
      .seq_job_desc(seq_job_desc),
      .seq_slot_adv(seq_slot_adv),
      .grid_written(grid_written),
      .chest_grid_req(chest_grid_req),
      .chest_grid_bank(chest_grid_bank),
      .chest_grid_sym(chest_grid_sym),
      .chest_grid_sc(chest_grid_sc),
      .grid_chest_gnt(grid_chest_gnt),
      .grid_chest_rvalid(grid_chest_rvalid),
      .grid_chest_rdata(grid_chest_rdata),
      .grid_chest_rexp0(grid_chest_rexp0),
      .grid_chest_rexp1(grid_chest_rexp1),
      .grid_chest_rflag(grid_chest_rflag),
      .chest_rs_start(chest_rs_start),
      .chest_rs_desc(chest_rs_desc),
      .chest_rs_sym(chest_rs_sym),
      .chest_rs_second(chest_rs_second),
      .rs_dmrs_valid(rs_dmrs_valid),
      .chest_rs_ready(chest_rs_ready),
      .rs_dmrs_sc(rs_dmrs_sc),
      .rs_dmrs_ref(rs_dmrs_ref),
      .rs_dmrs_kprime(rs_dmrs_kprime),
      .rs_dmrs_last(rs_dmrs_last),
      .eq_est_req(eq_est_req),
      .eq_est_ctx(eq_est_ctx),
      .eq_est_sym(eq_est_sym),
      .eq_est_sc(eq_est_sc),
      .chest_est_rvalid(chest_est_rvalid),
      .chest_est_rdata(chest_est_rdata),
      .chest_est_noise(chest_est_noise),
      .chest_est_ready(chest_est_ready),
      .chest_est_early(chest_est_early),
      .chest_est_fill(chest_est_fill),
      .chest_ctx_exp(chest_ctx_exp),
      .eq_sym_done(eq_sym_done),
      .eq_sym_done_ctx(eq_sym_done_ctx),
      .eq_sym_done_sym(eq_sym_done_sym),
      .eq_job_done(eq_job_done),
      .eq_job_done_ctx(eq_job_done_ctx),
      .cfg_ds_class(cfg_ds_class),
      .cfg_snr_class(cfg_snr_class),
      .cfg_cell_id(cfg_cell_id),
      .cfg_trk_ds_enable(cfg_trk_ds_class),
      .trk_ds_class(seq_ds_class),
      .chest_ifft_valid(chest_ifft_valid),
      .fft_ifft_ready(fft_ifft_ready),
      .chest_ifft_data(chest_ifft_data),
      .chest_ifft_last(chest_ifft_last),
      .chest_trk_valid(chest_trk_valid),
      .chest_trk_bank(chest_trk_bank),
      .chest_trk_sym(chest_trk_sym),
      .chest_trk_exp(chest_trk_exp),
      .chest_trk_freq_re(chest_trk_freq_re),
      .chest_trk_freq_im(chest_trk_freq_im),
      .chest_trk_freq_delta(chest_trk_freq_delta),
      .chest_trk_time_re(chest_trk_time_re),
      .chest_trk_time_im(chest_trk_time_im),
      .chest_trk_time_valid(chest_trk_time_valid),
      .chest_trk_time_dist(chest_trk_time_dist),
      .chest_trk_noise(chest_trk_noise),
      .chest_idle(chest_idle)
  );

  snp_eq u_eq (
      .clk(top_clk_eq),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_eq),
      .seq_job_valid(seq_job_valid),
      .seq_job_ctx(seq_job_ctx),
      .seq_job_bank(seq_job_bank),
      .seq_job_late(seq_job_late),
      .seq_job_desc(seq_job_desc),
      .grid_written(grid_written),
      .eq_grid_req(eq_grid_req),
      .eq_grid_bank(eq_grid_bank),
      .eq_grid_sym(eq_grid_sym),
      .eq_grid_sc(eq_grid_sc),
      .grid_eq_gnt(grid_eq_gnt),
      .grid_eq_rvalid(grid_eq_rvalid),
      .grid_eq_rdata(grid_eq_rdata),
      .grid_eq_rexp0(grid_eq_rexp0),
      .grid_eq_rexp1(grid_eq_rexp1),
      .grid_eq_rflag(grid_eq_rflag),
      .eq_rs_start(eq_rs_start),
      .eq_rs_desc(eq_rs_desc),
      .eq_rs_sym(eq_rs_sym),
      .rs_data_valid(rs_data_valid),
      .eq_rs_ready(eq_rs_ready),
      .rs_data_sc(rs_data_sc),
      .rs_data_last(rs_data_last),
      .rs_data_empty(rs_data_empty),
      .chest_est_ready(chest_est_ready),
      .chest_est_early(chest_est_early),
      .chest_est_fill(chest_est_fill),
      .chest_ctx_exp(chest_ctx_exp),
      .eq_est_req(eq_est_req),
      .eq_est_ctx(eq_est_ctx),
      .eq_est_sym(eq_est_sym),
      .eq_est_sc(eq_est_sc),
      .chest_est_rvalid(chest_est_rvalid),
      .chest_est_rdata(chest_est_rdata),
      .chest_est_noise(chest_est_noise),
      .eq_sym_done(eq_sym_done),
      .eq_sym_done_ctx(eq_sym_done_ctx),
      .eq_sym_done_sym(eq_sym_done_sym),
      .eq_job_done(eq_job_done),
      .eq_job_done_ctx(eq_job_done_ctx),
      .eq_job_done_flagged(eq_job_done_flagged),
      .eq_closing(eq_closing),
      .cfg_llr_scale(cfg_llr_scale),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata(axis_tdata),
      .axis_tkeep(axis_tkeep),
      .axis_tid(axis_tid),
      .axis_tuser(axis_tuser),
      .axis_tlast(axis_tlast),
      .eq_idle(eq_idle)
  );

  snp_pss u_pss (
      .clk(top_clk_pss),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_pss),
      .seq_smp_valid(seq_smp_valid),
      .fe_pss_valid(fe_pss_valid),
      .fe_pss_data(fe_pss_data),
      .seq_search_run(seq_search_run),
      .seq_search_burst(seq_search_burst),
      .seq_search_burst_num(seq_search_burst_num),
      .seq_search_end(seq_search_end),
      .seq_cand_lock(4'd0),
      .cfg_search_threshold(cfg_search_threshold),
      .pss_cand_valid(pss_cand_valid),
      .pss_cand_timing(pss_cand_timing),
      .pss_cand_root(pss_cand_root),
      .pss_cand_cfo(pss_cand_cfo),
      .pss_cand_metric(pss_cand_metric),
      .pss_cand_gen(pss_cand_gen),
      .pss_cand_fresh(pss_cand_fresh),
      .pss_best(pss_best),
      .pss_period_done(pss_period_done),
      .pss_idle(pss_idle)
  );

  snp_sss u_sss (
      .clk(top_clk_sss),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_sss),
      .seq_ram_sleep_sss(seq_ram_sleep[SNP_RAM_SSS]),
      .seq_job_valid(seq_job_valid),
      .seq_job_ctx(seq_job_ctx),
      .seq_job_bank(seq_job_bank),
      .seq_job_desc(seq_job_desc),
      .seq_slot_adv(seq_slot_adv),
      .seq_search_run(seq_search_run),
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
      .cfg_cell_id(cfg_cell_id),
      .cfg_search_margin(cfg_search_margin),
      .grid_written(grid_written),
      .sss_grid_req(sss_grid_req),
      .sss_grid_search(sss_grid_search),
      .sss_grid_bank(sss_grid_bank),
      .sss_grid_sym(sss_grid_sym),
      .sss_grid_sc(sss_grid_sc),
      .grid_sss_gnt(grid_sss_gnt),
      .grid_sss_rvalid(grid_sss_rvalid),
      .grid_sss_rdata(grid_sss_rdata),
      .grid_sss_rexp0(grid_sss_rexp0),
      .grid_sss_rexp1(grid_sss_rexp1),
      .grid_sss_rflag(grid_sss_rflag),
      .sss_cand_done(sss_cand_done),
      .sss_cand_done_cand(sss_cand_done_cand),
      .sss_lead(sss_lead),
      .sss_meas_valid(sss_meas_valid),
      .sss_meas_data(sss_meas_data),
      .sss_job_done(sss_job_done),
      .sss_job_done_ctx(sss_job_done_ctx),
      .sss_idle(sss_idle)
  );

  snp_trk u_trk (
      .clk(top_clk_trk),
      .rst_n(top_rst_n),
      .test_en(test_en),
      .seq_srst(seq_srst_trk),
      .seq_smp_boundary(seq_smp_boundary),
      .seq_smp_restart(seq_smp_restart),
      .seq_slot_count(seq_slot_count),
      .seq_count(seq_count),
      .seq_timing_d(seq_timing_d),
      .seq_ram_sleep_trk(seq_ram_sleep[SNP_RAM_TRK]),
      .fft_cp_valid(fft_cp_valid),
      .fft_cp_bank(fft_cp_bank),
      .fft_cp_sym(fft_cp_sym),
      .fft_cp_re(fft_cp_re),
      .fft_cp_im(fft_cp_im),
      .fft_out_valid(fft_out_valid),
      .fft_out_bin(fft_out_bin),
      .fft_out_ant(fft_out_ant),
      .fft_out_re(fft_out_re),
      .fft_out_im(fft_out_im),
      .fft_out_exp(fft_out_exp),
      .fft_out_inverse(fft_out_inverse),
      .fft_out_last(fft_out_last),
      .chest_trk_valid(chest_trk_valid),
      .chest_trk_bank(chest_trk_bank),
      .chest_trk_sym(chest_trk_sym),
      .chest_trk_exp(chest_trk_exp),
      .chest_trk_freq_re(chest_trk_freq_re),
      .chest_trk_freq_im(chest_trk_freq_im),
      .chest_trk_freq_delta(chest_trk_freq_delta),
      .chest_trk_time_re(chest_trk_time_re),
      .chest_trk_time_im(chest_trk_time_im),
      .chest_trk_time_valid(chest_trk_time_valid),
      .chest_trk_time_dist(chest_trk_time_dist),
      .chest_trk_noise(chest_trk_noise),
      .grid_trk_ramp(grid_trk_ramp),
      .cfg_trk_freq(cfg_trk_freq),
      .cfg_trk_sco(cfg_trk_sco),
      .cfg_trk_timing(cfg_trk_timing),
      .cfg_trk_ds_class(cfg_trk_ds_class),
      .cfg_trk_record(cfg_trk_record),
      .cfg_trk_clear(csr_trk_clear),
      .cfg_trk_gains(cfg_trk_gains),
      .trk_meas_valid(trk_meas_valid),
      .trk_meas_slot(trk_meas_slot),
      .trk_meas_freq(trk_meas_freq),
      .trk_meas_sco(trk_meas_sco),
      .trk_meas_timing(trk_meas_timing),
      .trk_freq(trk_freq),
      .trk_sco(trk_sco),
      .trk_timing_step(trk_timing_step),
      .trk_ds_class(trk_ds_class),
      .trk_rec_valid(trk_rec_valid),
      .trk_rec_data(trk_rec_data),
      .trk_close_due(trk_close_due),
      .trk_idle(trk_idle)
  );

  assign trx_gain = fe_gain;

endmodule
