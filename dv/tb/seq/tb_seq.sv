// Sequencer and register file testbench

`timescale 1ns / 100ps

module tb_seq;

  // Register map and codes as given in the interface specification
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] VERSION = 12'h004;
  localparam bit [11:0] CTRL = 12'h008;
  localparam bit [11:0] STATUS = 12'h00C;
  localparam bit [11:0] IRQ_STATUS = 12'h010;
  localparam bit [11:0] IRQ_MASK = 12'h014;
  localparam bit [11:0] QUEUE_STATUS = 12'h018;
  localparam bit [11:0] EVENT = 12'h01C;
  localparam bit [11:0] DESC0 = 12'h020;
  localparam bit [11:0] PUSH = 12'h038;
  localparam bit [11:0] COUNT_LO = 12'h040;
  localparam bit [11:0] COUNT_HI = 12'h044;
  localparam bit [11:0] ORIGIN_LO = 12'h048;
  localparam bit [11:0] ORIGIN_HI = 12'h04C;
  localparam bit [11:0] TIMING = 12'h050;
  localparam bit [11:0] WINDOW = 12'h054;
  localparam bit [11:0] NCO_INC = 12'h058;
  localparam bit [11:0] CARRIER_INC = 12'h05C;
  localparam bit [11:0] CELL = 12'h060;
  localparam bit [11:0] FE_CFG = 12'h064;
  localparam bit [11:0] AGC_CFG = 12'h068;
  localparam bit [11:0] AGC_LIMITS = 12'h06C;
  localparam bit [11:0] AGC_STATUS = 12'h070;
  localparam bit [11:0] WAKE_LEAD = 12'h074;
  localparam bit [11:0] DEADLINE = 12'h078;
  localparam bit [11:0] CHEST_CFG = 12'h07C;
  localparam bit [11:0] EQ_CFG = 12'h080;
  localparam bit [11:0] GATE_CFG = 12'h084;
  localparam bit [11:0] SEARCH_CFG = 12'h088;
  localparam bit [11:0] SEARCH_PERIOD = 12'h08C;
  localparam bit [11:0] SEARCH_STATUS = 12'h090;
  localparam bit [11:0] TRK_CFG = 12'h094;
  localparam bit [11:0] TRK_FREQ = 12'h098;
  localparam bit [11:0] TRK_SCO = 12'h09C;
  localparam bit [11:0] TRK_TIMING = 12'h0A0;
  localparam bit [11:0] MEAS_STATUS = 12'h0A4;
  localparam bit [11:0] MEAS0 = 12'h0A8;
  localparam bit [11:0] MEAS3 = 12'h0B4;
  localparam bit [11:0] DRX_CFG = 12'h0B8;
  localparam bit [11:0] DRX_SLEEP = 12'h0BC;
  localparam bit [11:0] DRX_LEAD0 = 12'h0C0;
  localparam bit [11:0] DRX_LEAD1 = 12'h0C4;
  localparam bit [11:0] DRX_STATUS = 12'h0C8;
  localparam bit [11:0] DRX_SLEPT = 12'h0CC;
  localparam int ST_PUSH_FULL = 0;
  localparam int ST_PUSH_MALFORMED = 1;
  localparam int ST_PUSH_ORDER = 2;
  localparam int ST_JOB_LATE = 3;
  localparam int ST_JOB_NO_BANK = 4;
  localparam int ST_FFT_OVERRUN = 5;
  localparam int ST_STROBE_GAP = 6;
  localparam int ST_MEAS_MISSING = 7;
  localparam int ST_MEAS_OVERFLOW = 8;
  localparam int ST_EVENT_OVERFLOW = 9;
  localparam int OUT_QUEUED = 0;
  localparam int OUT_FULL = 1;
  localparam int OUT_MALFORMED = 2;
  localparam int OUT_ORDER = 3;
  localparam int OUT_JOIN = 4;
  localparam int OUT_SRST = 5;
  localparam int SLOT = 7680;
  localparam int SEARCH = 0;
  localparam int SSB = 1;
  localparam int PDCCH = 2;
  localparam int PDSCH = 3;
  localparam int OFFSET[14] = '{
      0,
      552,
      1100,
      1648,
      2196,
      2744,
      3292,
      3840,
      4392,
      4940,
      5488,
      6036,
      6584,
      7132
  };

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;
  longint max_cycles = 0;
  int     seed = 1;
  int     errors = 0;
  string  test;

  always #5 clk = ~clk;

  // Assert the asynchronous reset before the first clock edge
  initial #1 rst_n = 1'b0;

  // Design ports
  logic         trx_strobe = 1'b0;
  logic [ 11:0] trx_a0_i = '0;
  logic [ 11:0] trx_a0_q = '0;
  logic [ 11:0] trx_a1_i = '0;
  logic [ 11:0] trx_a1_q = '0;
  logic         apb_psel = 1'b0;
  logic         apb_penable = 1'b0;
  logic         apb_pwrite = 1'b0;
  logic [ 11:0] apb_paddr = '0;
  logic [ 31:0] apb_pwdata = '0;
  logic [  3:0] apb_pstrb = '0;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic         irq;
  logic         csr_gclk;
  logic         rst_n_sync;
  logic         csr_enable;
  logic         csr_srst_req;
  logic         csr_push_req;
  logic [191:0] csr_push_desc;
  logic [ 63:0] cfg_origin;
  logic [ 15:0] cfg_timing_d;
  logic [  5:0] cfg_window_adv;
  logic [ 11:0] cfg_wake_lead;
  logic [ 13:0] cfg_deadline;
  logic         cfg_gating;
  logic [  3:0] cfg_dc_shift;
  logic [  4:0] cfg_iq_step;
  logic         cfg_iq_enable;
  logic         cfg_iq_freeze;
  logic         cfg_agc_enable;
  logic [  4:0] cfg_agc_manual;
  logic [  5:0] cfg_agc_target;
  logic [  3:0] cfg_agc_hyst;
  logic [  4:0] cfg_agc_min;
  logic [  4:0] cfg_agc_max;
  logic [  7:0] cfg_agc_latency;
  logic [ 31:0] cfg_nco_inc;
  logic [ 31:0] cfg_carrier_inc;
  logic [  9:0] cfg_cell_id;
  logic [  8:0] cfg_crb_offset;
  logic [  1:0] cfg_ds_class;
  logic [  1:0] cfg_snr_class;
  logic [  7:0] cfg_llr_scale;
  logic         seq_smp_valid;
  logic [ 47:0] seq_smp_data;
  logic [ 63:0] seq_smp_index;
  logic         seq_smp_sym_start;
  logic [  3:0] seq_smp_sym;
  logic [  9:0] seq_smp_sym_len;
  logic         seq_smp_boundary;
  logic         seq_smp_restart;
  logic [  9:0] seq_smp_skip;
  logic [ 31:0] seq_smp_skip_phase;
  logic         seq_gain_hold;
  logic         seq_commit;
  logic [ 63:0] seq_count;
  logic         seq_push_ack;
  logic [  1:0] seq_push_status;
  logic         seq_job_valid;
  logic [  2:0] seq_job_ctx;
  logic         seq_job_bank;
  logic         seq_job_late;
  logic [191:0] seq_job_desc;
  logic [ 11:0] seq_slot_adv;
  logic         seq_fft_req_valid;
  logic         fft_req_ready = 1'b1;
  logic [ 15:0] seq_fft_req_start;
  logic         seq_fft_req_bank;
  logic [  3:0] seq_fft_req_sym;
  logic [  4:0] seq_fft_req_gain;
  logic [  3:0] seq_fft_req_shift0;
  logic [  3:0] seq_fft_req_shift1;
  logic [  5:0] seq_fft_req_adv;
  logic         seq_fft_req_search;
  logic         seq_fft_req_late;
  logic [ 31:0] seq_fft_req_rot_inc;
  logic [ 11:0] seq_fft_req_rot_offset;
  logic         fft_done_valid = 1'b0;
  logic         fft_done_search = 1'b0;
  logic         fft_done_bank = 1'b0;
  logic [  3:0] fft_done_sym = '0;
  logic         fft_done_overrun = 1'b0;
  logic         seq_bank_alloc;
  logic         seq_bank_alloc_id;
  logic         seq_bank_release;
  logic         seq_bank_release_id;
  logic [ 27:0] grid_written = '0;
  logic [ 31:0] grid_search_written = '0;
  logic         fe_sym_valid = 1'b0;
  logic [  3:0] fe_sym_index = '0;
  logic [  4:0] fe_sym_gain = '0;
  logic [  3:0] fe_sym_shift0 = '0;
  logic [  3:0] fe_sym_shift1 = '0;
  logic         eq_job_done = 1'b0;
  logic [  2:0] eq_job_done_ctx = '0;
  logic         eq_job_done_flagged = 1'b0;
  logic         eq_closing = 1'b0;
  logic         seq_srst;
  logic         seq_busy;
  logic [  3:0] seq_queue_count;
  logic [  2:0] seq_ctx_used;
  logic [  1:0] seq_slots;
  logic         seq_event_valid;
  logic [  3:0] seq_event_code;
  logic [  3:0] seq_event_tag;
  logic         seq_event_irq;
  logic [  9:0] seq_status_set;
  logic         seq_gate_fe;
  logic         seq_gate_fft;
  logic         seq_gate_buf;
  logic         seq_gate_grid;
  logic         seq_gate_rs;
  logic         seq_gate_chest;
  logic         seq_gate_eq;
  logic         seq_gate_csr;
  logic         seq_gate_pss;
  logic         seq_gate_sss;
  logic         seq_gate_trk;
  logic         seq_buf_sleep;
  logic         seq_gating;
  logic         sss_meas_valid = 1'b0;
  logic [127:0] sss_meas_data = '0;
  logic         trk_rec_valid = 1'b0;
  logic [127:0] trk_rec_data = '0;
  logic [ 13:0] seq_search_status;
  logic [ 31:0] seq_trk_freq;
  logic [ 31:0] seq_trk_sco;
  logic [ 15:0] seq_trk_g;
  logic [  7:0] cfg_search_threshold;
  logic [  7:0] cfg_search_margin;
  logic [  3:0] cfg_search_bursts;
  logic [ 20:0] cfg_search_period;
  logic         cfg_trk_freq;
  logic         cfg_trk_sco;
  logic         cfg_trk_timing;
  logic         cfg_trk_ds_class;
  logic         cfg_trk_record;
  logic [ 23:0] cfg_trk_gains;
  logic         csr_trk_clear;

  logic         seq_search_run;
  logic         seq_search_burst;
  logic [  3:0] seq_search_burst_num;
  logic         seq_search_end;
  logic         pss_period_done = 1'b0;
  logic [  3:0] pss_cand_valid = '0;
  logic [ 83:0] pss_cand_timing = '0;
  logic [  7:0] pss_cand_root = '0;
  logic [ 63:0] pss_cand_cfo = '0;
  logic [ 15:0] pss_cand_gen = '0;
  logic [  1:0] pss_best = '0;
  wire  [  3:0] seq_cand_lock = u_seq.seq_cand_lock;
  logic         seq_sss_start;
  logic [  1:0] seq_sss_cand;
  logic [  3:0] seq_sss_gen;
  logic [  1:0] seq_sss_root;
  logic         seq_sss_bank;
  logic [  3:0] seq_sss_slot;
  logic [ 31:0] seq_sss_timing;
  logic [ 15:0] seq_sss_cfo;
  logic [  5:0] seq_sss_adv;
  logic         sss_cand_done = 1'b0;
  logic [  1:0] sss_cand_done_cand = '0;
  logic         sss_lead = 1'b0;
  logic         sss_job_done = 1'b0;
  logic         sss_grid_req = 1'b0;
  logic [  2:0] sss_job_done_ctx = '0;
  logic         trk_meas_valid = 1'b0;
  logic [ 13:0] trk_meas_slot = '0;
  logic         trk_meas_freq = 1'b0;
  logic         trk_meas_sco = 1'b0;
  logic         trk_meas_timing = 1'b0;
  logic [ 31:0] trk_freq = '0;
  logic [ 31:0] trk_sco = '0;
  logic [  7:0] trk_timing_step = '0;
  logic [  1:0] trk_ds_class = '0;
  logic [ 13:0] seq_slot_count;
  logic [ 31:0] seq_nco_inc;
  logic [ 15:0] seq_timing_d;
  logic [  1:0] seq_ds_class;
  logic         clk_core;
  logic         seq_gate_core;
  logic [  6:0] seq_ram_sleep;
  logic         seq_asleep;
  logic [ 31:0] seq_drx_slept;
  logic         cfg_drx_enable;
  logic [ 23:0] cfg_drx_sleep_lead;
  logic [ 15:0] cfg_drx_lead_fe;
  logic [ 15:0] cfg_drx_lead_fft;
  logic [ 15:0] cfg_drx_lead_pss;
  logic [ 15:0] cfg_drx_lead_trk;

  // Unit stand-ins: idle flags and requests that the DRX tests drive
  logic         fe_idle = 1'b1;
  logic         fft_idle = 1'b1;
  logic         grid_idle = 1'b1;
  logic         rs_idle = 1'b1;
  logic         chest_idle = 1'b1;
  logic         eq_idle = 1'b1;
  logic         pss_idle = 1'b1;
  logic         sss_idle = 1'b1;
  logic         trk_idle = 1'b1;
  logic         fe_pss_valid = 1'b0;

  snp_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  snp_clk_gate u_csr_gate (
      .clk    (clk),
      .en     (seq_gate_csr),
      .test_en(1'b0),
      .gclk   (csr_gclk)
  );

  snp_clk_gate u_core_gate (
      .clk    (clk),
      .en     (seq_gate_core),
      .test_en(1'b0),
      .gclk   (clk_core)
  );

  snp_seq u_seq (
      .clk                 (clk),
      .clk_core            (clk_core),
      .rst_n               (rst_n_sync),
      .test_en             (1'b0),
      .trx_strobe          (trx_strobe),
      .trx_a0_i            (trx_a0_i),
      .trx_a0_q            (trx_a0_q),
      .trx_a1_i            (trx_a1_i),
      .trx_a1_q            (trx_a1_q),
      .apb_psel            (apb_psel),
      .csr_enable          (csr_enable),
      .csr_srst_req        (csr_srst_req),
      .csr_push_req        (csr_push_req),
      .csr_push_desc       (csr_push_desc),
      .cfg_origin          (cfg_origin),
      .cfg_timing_d        (cfg_timing_d),
      .cfg_window_adv      (cfg_window_adv),
      .cfg_wake_lead       (cfg_wake_lead),
      .cfg_deadline        (cfg_deadline),
      .cfg_gating          (cfg_gating),
      .cfg_nco_inc         (cfg_nco_inc),
      .cfg_ds_class        (cfg_ds_class),
      .cfg_trk_freq        (cfg_trk_freq),
      .cfg_trk_sco         (cfg_trk_sco),
      .cfg_trk_timing      (cfg_trk_timing),
      .cfg_trk_ds_class    (cfg_trk_ds_class),
      .csr_trk_clear       (csr_trk_clear),
      .cfg_search_bursts   (cfg_search_bursts),
      .cfg_search_period   (cfg_search_period),
      .seq_smp_valid       (seq_smp_valid),
      .seq_smp_data        (seq_smp_data),
      .seq_smp_index       (seq_smp_index),
      .seq_smp_sym_start   (seq_smp_sym_start),
      .seq_smp_sym         (seq_smp_sym),
      .seq_smp_sym_len     (seq_smp_sym_len),
      .seq_smp_boundary    (seq_smp_boundary),
      .seq_smp_restart     (seq_smp_restart),
      .seq_smp_skip        (seq_smp_skip),
      .seq_smp_skip_phase  (seq_smp_skip_phase),
      .seq_gain_hold       (seq_gain_hold),
      .seq_commit          (seq_commit),
      .seq_count           (seq_count),
      .seq_push_ack        (seq_push_ack),
      .seq_push_status     (seq_push_status),
      .seq_job_valid       (seq_job_valid),
      .seq_job_ctx         (seq_job_ctx),
      .seq_job_bank        (seq_job_bank),
      .seq_job_late        (seq_job_late),
      .seq_job_desc        (seq_job_desc),
      .seq_slot_adv        (seq_slot_adv),
      .seq_fft_req_valid   (seq_fft_req_valid),
      .fft_req_ready       (fft_req_ready),
      .seq_fft_req_start   (seq_fft_req_start),
      .seq_fft_req_bank    (seq_fft_req_bank),
      .seq_fft_req_sym     (seq_fft_req_sym),
      .seq_fft_req_gain    (seq_fft_req_gain),
      .seq_fft_req_shift0  (seq_fft_req_shift0),
      .seq_fft_req_shift1  (seq_fft_req_shift1),
      .seq_fft_req_adv     (seq_fft_req_adv),
      .seq_fft_req_search  (seq_fft_req_search),
      .seq_fft_req_late    (seq_fft_req_late),
      .seq_fft_req_rot_inc (seq_fft_req_rot_inc),
      .seq_fft_req_rot_offset(seq_fft_req_rot_offset),
      .fft_done_valid      (fft_done_valid),
      .fft_done_search     (fft_done_search),
      .fft_done_bank       (fft_done_bank),
      .fft_done_sym        (fft_done_sym),
      .fft_done_overrun    (fft_done_overrun),
      .seq_bank_alloc      (seq_bank_alloc),
      .seq_bank_alloc_id   (seq_bank_alloc_id),
      .seq_bank_release    (seq_bank_release),
      .seq_bank_release_id (seq_bank_release_id),
      .grid_written        (grid_written),
      .grid_search_written (grid_search_written),
      .fe_sym_valid        (fe_sym_valid),
      .fe_sym_index        (fe_sym_index),
      .fe_sym_gain         (fe_sym_gain),
      .fe_sym_shift0       (fe_sym_shift0),
      .fe_sym_shift1       (fe_sym_shift1),
      .eq_job_done         (eq_job_done),
      .eq_job_done_ctx     (eq_job_done_ctx),
      .eq_job_done_flagged (eq_job_done_flagged),
      .seq_search_run      (seq_search_run),
      .seq_search_burst    (seq_search_burst),
      .seq_search_burst_num(seq_search_burst_num),
      .seq_search_end      (seq_search_end),
      .pss_period_done     (pss_period_done),
      .pss_cand_valid      (pss_cand_valid),
      .pss_cand_timing     (pss_cand_timing),
      .pss_cand_root       (pss_cand_root),
      .pss_cand_cfo        (pss_cand_cfo),
      .pss_cand_gen        (pss_cand_gen),
      .pss_best            (pss_best),
      .seq_sss_start       (seq_sss_start),
      .seq_sss_cand        (seq_sss_cand),
      .seq_sss_gen         (seq_sss_gen),
      .seq_sss_root        (seq_sss_root),
      .seq_sss_bank        (seq_sss_bank),
      .seq_sss_slot        (seq_sss_slot),
      .seq_sss_timing      (seq_sss_timing),
      .seq_sss_cfo         (seq_sss_cfo),
      .seq_sss_adv         (seq_sss_adv),
      .sss_cand_done       (sss_cand_done),
      .sss_cand_done_cand  (sss_cand_done_cand),
      .sss_lead            (sss_lead),
      .sss_job_done        (sss_job_done),
      .sss_job_done_ctx    (sss_job_done_ctx),
      .seq_search_status   (seq_search_status),
      .seq_slot_count      (seq_slot_count),
      .trk_meas_valid      (trk_meas_valid),
      .trk_meas_slot       (trk_meas_slot),
      .trk_meas_freq       (trk_meas_freq),
      .trk_meas_sco        (trk_meas_sco),
      .trk_meas_timing     (trk_meas_timing),
      .trk_freq            (trk_freq),
      .trk_sco             (trk_sco),
      .trk_timing_step     (trk_timing_step),
      .trk_ds_class        (trk_ds_class),
      .seq_nco_inc         (seq_nco_inc),
      .seq_timing_d        (seq_timing_d),
      .seq_ds_class        (seq_ds_class),
      .seq_trk_freq        (seq_trk_freq),
      .seq_trk_sco         (seq_trk_sco),
      .seq_trk_g           (seq_trk_g),
      .seq_srst            (seq_srst),
      .seq_busy            (seq_busy),
      .seq_queue_count     (seq_queue_count),
      .seq_ctx_used        (seq_ctx_used),
      .seq_slots           (seq_slots),
      .seq_event_valid     (seq_event_valid),
      .seq_event_code      (seq_event_code),
      .seq_event_tag       (seq_event_tag),
      .seq_event_irq       (seq_event_irq),
      .seq_status_set      (seq_status_set),
      .fe_idle             (fe_idle),
      .fe_buf_we           (1'b0),
      .fft_idle            (fft_idle),
      .fft_out_valid       (1'b0),
      .chest_ifft_valid    (1'b0),
      .grid_idle           (grid_idle),
      .chest_grid_req      (1'b0),
      .eq_grid_req         (1'b0),
      .sss_grid_req        (sss_grid_req),
      .rs_idle             (rs_idle),
      .chest_rs_start      (1'b0),
      .eq_rs_start         (1'b0),
      .chest_idle          (chest_idle),
      .eq_est_req          (1'b0),
      .eq_sym_done         (1'b0),
      .eq_idle             (eq_idle),
      .pss_idle            (pss_idle),
      .fe_pss_valid        (fe_pss_valid),
      .sss_idle            (sss_idle),
      .trk_idle            (trk_idle),
      .fft_cp_valid        (1'b0),
      .fft_out_inverse     (1'b0),
      .chest_trk_valid     (1'b0),
      .seq_gate_fe         (seq_gate_fe),
      .seq_gate_fft        (seq_gate_fft),
      .seq_gate_buf        (seq_gate_buf),
      .seq_gate_grid       (seq_gate_grid),
      .seq_gate_rs         (seq_gate_rs),
      .seq_gate_chest      (seq_gate_chest),
      .seq_gate_eq         (seq_gate_eq),
      .seq_gate_csr        (seq_gate_csr),
      .seq_gate_pss        (seq_gate_pss),
      .seq_gate_sss        (seq_gate_sss),
      .seq_gate_trk        (seq_gate_trk),
      .seq_buf_sleep       (seq_buf_sleep),
      .seq_gating          (seq_gating),
      .seq_gate_core       (seq_gate_core),
      .seq_ram_sleep       (seq_ram_sleep),
      .seq_asleep          (seq_asleep),
      .seq_drx_slept       (seq_drx_slept),
      .cfg_drx_enable      (cfg_drx_enable),
      .cfg_drx_sleep_lead  (cfg_drx_sleep_lead),
      .cfg_drx_lead_fe     (cfg_drx_lead_fe),
      .cfg_drx_lead_fft    (cfg_drx_lead_fft),
      .cfg_drx_lead_pss    (cfg_drx_lead_pss),
      .cfg_drx_lead_trk    (cfg_drx_lead_trk)
  );

  snp_csr u_csr (
      .clk                 (clk),
      .csr_gclk            (csr_gclk),
      .rst_n               (rst_n_sync),
      .test_en             (1'b0),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (3'd0),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .seq_gate_csr        (seq_gate_csr),
      .seq_gate_core       (seq_gate_core),
      .seq_commit          (seq_commit),
      .seq_srst            (seq_srst),
      .seq_count           (seq_count),
      .seq_busy            (seq_busy),
      .seq_queue_count     (seq_queue_count),
      .seq_ctx_used        (seq_ctx_used),
      .seq_slots           (seq_slots),
      .seq_event_valid     (seq_event_valid),
      .seq_event_code      (seq_event_code),
      .seq_event_tag       (seq_event_tag),
      .seq_event_irq       (seq_event_irq),
      .seq_status_set      (seq_status_set),
      .seq_push_ack        (seq_push_ack),
      .seq_push_status     (seq_push_status),
      .eq_closing          (eq_closing),
      .fe_gain             (5'd0),
      .fe_agc_level        (6'd0),
      .seq_search_status   (seq_search_status),
      .seq_trk_freq        (seq_trk_freq),
      .seq_trk_sco         (seq_trk_sco),
      .seq_trk_g           (seq_trk_g),
      .sss_meas_valid      (sss_meas_valid),
      .sss_meas_data       (sss_meas_data),
      .trk_rec_valid       (trk_rec_valid),
      .trk_rec_data        (trk_rec_data),
      .csr_push_req        (csr_push_req),
      .csr_push_desc       (csr_push_desc),
      .csr_enable          (csr_enable),
      .csr_srst_req        (csr_srst_req),
      .cfg_dc_shift        (cfg_dc_shift),
      .cfg_iq_step         (cfg_iq_step),
      .cfg_iq_enable       (cfg_iq_enable),
      .cfg_iq_freeze       (cfg_iq_freeze),
      .cfg_agc_enable      (cfg_agc_enable),
      .cfg_agc_manual      (cfg_agc_manual),
      .cfg_agc_target      (cfg_agc_target),
      .cfg_agc_hyst        (cfg_agc_hyst),
      .cfg_agc_min         (cfg_agc_min),
      .cfg_agc_max         (cfg_agc_max),
      .cfg_agc_latency     (cfg_agc_latency),
      .cfg_nco_inc         (cfg_nco_inc),
      .cfg_carrier_inc     (cfg_carrier_inc),
      .cfg_cell_id         (cfg_cell_id),
      .cfg_crb_offset      (cfg_crb_offset),
      .cfg_window_adv      (cfg_window_adv),
      .cfg_timing_d        (cfg_timing_d),
      .cfg_origin          (cfg_origin),
      .cfg_wake_lead       (cfg_wake_lead),
      .cfg_deadline        (cfg_deadline),
      .cfg_ds_class        (cfg_ds_class),
      .cfg_snr_class       (cfg_snr_class),
      .cfg_llr_scale       (cfg_llr_scale),
      .cfg_gating          (cfg_gating),
      .cfg_search_threshold(cfg_search_threshold),
      .cfg_search_margin   (cfg_search_margin),
      .cfg_search_bursts   (cfg_search_bursts),
      .cfg_search_period   (cfg_search_period),
      .cfg_trk_freq        (cfg_trk_freq),
      .cfg_trk_sco         (cfg_trk_sco),
      .cfg_trk_timing      (cfg_trk_timing),
      .cfg_trk_ds_class    (cfg_trk_ds_class),
      .cfg_trk_record      (cfg_trk_record),
      .cfg_trk_gains       (cfg_trk_gains),
      .csr_trk_clear       (csr_trk_clear),
      .seq_asleep          (seq_asleep),
      .seq_drx_slept       (seq_drx_slept),
      .cfg_drx_enable      (cfg_drx_enable),
      .cfg_drx_sleep_lead  (cfg_drx_sleep_lead),
      .cfg_drx_lead_fe     (cfg_drx_lead_fe),
      .cfg_drx_lead_fft    (cfg_drx_lead_fft),
      .cfg_drx_lead_pss    (cfg_drx_lead_pss),
      .cfg_drx_lead_trk    (cfg_drx_lead_trk)
  );

  // Check only once the first reset has reached every flop
  bit  checks_armed = 1'b0;
  wire checking = checks_armed && rst_n_sync;

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Count cycles and stop at the cycle limit
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles != 0 && cycle >= max_cycles) begin
      $display("TEST FAILED: %s, watchdog at %0d cycles", test, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Sample strobes

  bit     strobe_run = 1'b0;
  int     strobe_period = 10;
  int     strobe_wait = 0;
  bit     manual_strobe = 1'b0;
  longint model_count = 0;
  longint last_accept = -100;

  always @(negedge clk) begin
    if (!manual_strobe) begin
      trx_strobe <= 1'b0;
      if (strobe_run) begin
        if (strobe_wait <= 0) begin
          trx_strobe <= 1'b1;
          trx_a0_i   <= 12'($urandom);
          trx_a0_q   <= 12'($urandom);
          trx_a1_i   <= 12'($urandom);
          trx_a1_q   <= 12'($urandom);
          strobe_wait = strobe_period - 1;
        end else begin
          strobe_wait--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the interface rules

  // Shadow and plain registers as software sees them
  logic [15:0] model_d_pending = 0;
  logic [15:0] model_d_active = 0;
  logic [5:0] model_a_pending = 0;
  logic [5:0] model_a_active = 0;
  bit model_enable = 0;
  longint unsigned model_origin = 0;
  int model_lead = 0;
  int model_deadline = 0;

  // Boundaries
  bit model_running = 0;
  bit model_restart_due = 0;
  bit model_in_slot = 0;
  longint model_s_next = 0;
  longint model_b_next = 0;
  longint model_b_cur = 0;
  int model_sym = 0;
  bit model_commit_due = 0;

  // Tracking loop model: measurements by slot, loop state and drift
  typedef struct {
    bit freq;
    bit sco;
    bit timing;
    longint freq_value;
    longint rate_value;
    int step;
    int ds;
  } meas_t;
  meas_t meas_by_slot[int];
  int model_slot_next = 0;
  bit model_trk_en[4];
  longint model_f = 0;
  longint model_rate = 0;
  int model_g = 0;
  longint model_acc = 0;
  bit model_clear_pending = 0;
  bit model_expect_freq[2];
  bit model_expect_pdsch[2];
  int model_missing = 0;
  int model_applied = 0;

  function automatic longint model_d_total();
    return longint'($signed(16'(model_d_active + 16'(model_g))));
  endfunction

  // Apply the loops at the boundary that starts slot m
  task automatic model_track_boundary(bit slot_starting, bit slot_pdsch);
    int m = model_slot_next;
    int due = (m - 2) & 16'h3FFF;
    bit got_freq = 0;
    bit got_sco = 0;
    bit got_timing = 0;
    longint move;
    meas_t meas;
    model_slot_next = (model_slot_next + 1) & 16'h3FFF;
    if (meas_by_slot.exists(due)) begin
      meas = meas_by_slot[due];
      got_freq = meas.freq;
      got_sco = meas.sco;
      got_timing = meas.timing;
      meas_by_slot.delete(due);
    end
    if (model_trk_en[0] && model_expect_freq[1] && !got_freq ||
        model_trk_en[1] && model_expect_pdsch[1] && !got_sco ||
        (model_trk_en[2] || model_trk_en[3]) && model_expect_pdsch[1] && !got_timing)
    begin
      model_missing++;
      if (verbose)
        $display(
            "  model: slot %0d missing, expect %b %b, got %b %b %b",
            due,
            model_expect_freq[1],
            model_expect_pdsch[1],
            got_freq,
            got_sco,
            got_timing
        );
    end
    model_expect_freq[1]  = model_expect_freq[0];
    model_expect_freq[0]  = slot_starting;
    model_expect_pdsch[1] = model_expect_pdsch[0];
    model_expect_pdsch[0] = slot_starting && slot_pdsch;
    if (model_clear_pending) begin
      model_clear_pending = 0;
      model_f = 0;
      model_rate = 0;
      model_g = 0;
      model_acc = 0;
      return;
    end
    move = model_acc >>> 32;
    model_acc -= move << 32;
    model_g =
        int'($signed(16'(model_g + int'(move) + (model_trk_en[2] && got_timing ? meas.step : 0))));
    if (model_trk_en[0] && got_freq) model_f = meas.freq_value;
    if (model_trk_en[1] && got_sco) model_rate = meas.rate_value;
    if (got_freq || got_sco || got_timing) model_applied++;
  endtask
  bit expect_valid = 0;
  bit expect_boundary = 0;
  bit expect_restart = 0;
  bit expect_sym_start = 0;
  int expect_sym = 0;
  int expect_len = 0;
  longint expect_index = 0;
  logic [47:0] expect_data = 0;
  bit expect_gap = 0;
  int boundaries_seen = 0;
  int restarts_seen = 0;
  longint boundary_log[$];

  // Jobs
  typedef struct {
    logic [191:0] desc;
    int outcome;
  } push_t;
  logic [191:0] model_queue[$];
  bit model_last_valid = 0;
  longint unsigned model_last_t = 0;
  bit [3:0] model_group_types = 0;
  bit [13:0] model_group_pdcch = 0;
  bit [13:0] model_group_pdsch = 0;
  bit model_srst_busy = 0;

  typedef struct {
    bit valid;
    bit started;
    longint unsigned t;
    longint unsigned start;
    longint unsigned deadline;
    bit [13:0] syms;
    bit [13:0] cap;
    bit [13:0] pdcch;
    bit pdsch;
    int jobs;
    int adv;
    bit [13:0] requested;
  } slot_t;
  slot_t model_slot[2];
  bit model_no_bank_valid = 0;
  longint unsigned model_no_bank_t = 0;

  // Expected dispatch-side actions, in order
  typedef struct {
    int kind;  // 0 dispatch, 1 late, 2 no bank
    logic [191:0] desc;
    int bank;
    bit join_late;
  } action_t;
  action_t expected_actions[$];
  bit model_search_active = 0;
  int model_search_bank = 0;
  int model_search_tag = 0;
  longint unsigned model_search_start = 0;
  int dispatched = 0;
  int rejected_late = 0;
  int rejected_no_bank = 0;

  // Contexts as seen on the dispatch bus
  bit ctx_busy[6];
  logic [191:0] ctx_desc[6];
  int ctx_bank[6];

  function automatic bit [13:0] job_syms(logic [191:0] desc);
    /* verilator no_inline_task */
    int start = desc[21:18];
    int num = desc[25:22];
    bit [13:0] mask = 0;
    for (int l = 0; l < 14; l++) if (l >= start && l < start + num) mask[l] = 1;
    return mask;
  endfunction

  function automatic longint unsigned desc_t(logic [191:0] desc);
    /* verilator no_inline_task */
    return desc[95:32];
  endfunction

  // Field checks, written from the list of PUSH checks
  function automatic bit fields_bad(logic [191:0] desc);
    /* verilator no_inline_task */
    int kind = desc[1:0];
    int modulation = desc[9:8];
    bit layers = desc[10];
    int start = desc[21:18];
    int num = desc[25:22];
    int slot = desc[109:106];
    int rb_start = desc[114:110];
    int rb_num = desc[119:115];
    bit type2 = desc[120];
    bit double_symbol = desc[121];
    int cdm_nodata = desc[123:122];
    int port = desc[127:124];
    bit [13:0] dmrs = desc[158:145];
    bit [13:0] capture = desc[173:160];
    bit [13:0] syms = job_syms(desc);
    int group;
    int port_max;
    if (kind == SEARCH) return 0;
    if (start + num > 14 || num == 0 || rb_num == 0 || rb_start + rb_num > 25 || slot > 9) return 1;
    if (kind == SSB && (num != 4 || layers || 12 * rb_start + int'(desc[181:178]) > 60)) return 1;
    if (kind == PDCCH && (modulation != 0 || layers)) return 1;
    if (layers && port % 2 == 1) return 1;
    port_max = type2 ? (double_symbol ? 11 : 5) : (double_symbol ? 7 : 3);
    if (port > port_max) return 1;
    group = type2 ? (port / 2) % 3 : (port / 2) % 2;
    if (cdm_nodata == 0 || cdm_nodata < group + 1) return 1;
    if (kind == PDSCH && (dmrs & syms) == 0) return 1;
    if (double_symbol) begin
      for (int l = 0; l < 14; l++) begin
        if (dmrs[l] && (syms[l] != (l + 1 < 14 ? syms[l+1] : 1'b0))) return 1;
      end
      if (kind == PDSCH && ((dmrs & syms) & ((dmrs & syms) >> 1)) != 0) return 1;
    end
    if (kind != PDCCH && capture != 0) return 1;
    return 0;
  endfunction

  // Outcome of a push against the model state
  function automatic int push_outcome(logic [191:0] desc, output int join_bank);
    int kind = desc[1:0];
    longint unsigned t = desc_t(desc);
    bit [13:0] syms = job_syms(desc);
    bit same_t = model_last_valid && t == model_last_t;
    join_bank = -1;
    if (kind == PDSCH) begin
      for (int b = 0; b < 2; b++) begin
        if (join_bank < 0 && model_slot[b].valid && model_slot[b].cap != 0 && model_slot[b].t == t &&
            !(model_count > model_slot[b].deadline) && (syms & ~model_slot[b].cap) == 0) begin
          join_bank = b;
        end
      end
    end
    if (join_bank >= 0) begin
      if (fields_bad(
              desc
          ) || model_slot[join_bank].pdsch || (model_slot[join_bank].pdcch & syms) != 0)
        return OUT_MALFORMED;
      return OUT_JOIN;
    end
    if (model_queue.size() == 8) return OUT_FULL;
    if (fields_bad(desc)) return OUT_MALFORMED;
    if (same_t && (model_group_types[kind] || kind == SEARCH || model_group_types[SEARCH] ||
                   (kind == PDCCH && (model_group_pdsch & syms) != 0) ||
                   (kind == PDSCH && (model_group_pdcch & syms) != 0)))
      return OUT_MALFORMED;
    if (model_last_valid && t < model_last_t) return OUT_ORDER;
    return OUT_QUEUED;
  endfunction

  // Apply an accepted push to the model
  task automatic model_push(logic [191:0] desc, int outcome, int join_bank);
    int kind = desc[1:0];
    longint unsigned t = desc_t(desc);
    bit [13:0] syms = job_syms(desc);
    if (outcome == OUT_JOIN) begin
      action_t action;
      model_slot[join_bank].pdsch = 1;
      model_slot[join_bank].jobs++;
      action.kind = 0;
      action.desc = desc;
      action.bank = join_bank;
      action.join_late = 1;
      expected_actions.push_back(action);
    end else if (outcome == OUT_QUEUED) begin
      if (!(model_last_valid && t == model_last_t)) begin
        model_group_types = 0;
        model_group_pdcch = 0;
        model_group_pdsch = 0;
      end
      model_group_types[kind] = 1;
      if (kind == PDCCH) model_group_pdcch |= syms;
      if (kind == PDSCH) model_group_pdsch |= syms;
      model_last_valid = 1;
      model_last_t = t;
      model_queue.push_back(desc);
    end
  endtask

  // Decide on the queue head as the dispatch rules say
  task automatic model_dispatch();
    logic [191:0] head;
    longint unsigned t;
    longint unsigned due;
    action_t action;
    int bank;
    if (model_queue.size() == 0 || !model_running) return;
    head = model_queue[0];
    t = desc_t(head);
    due = model_b_next - model_lead;
    action.desc = head;
    action.join_late = 0;
    action.bank = -1;
    if (t < model_s_next || (t == model_s_next && model_count > due)) begin
      action.kind = 1;
    end else if (t == model_s_next && model_count == due && head[1:0] == SEARCH) begin
      bank = -1;
      for (int b = 1; b >= 0; b--)
        if (!model_slot[b].valid && !(model_search_active && model_search_bank == b)) bank = b;
      if (model_search_active || bank < 0) begin
        action.kind = 2;
      end else begin
        action.kind = 0;
        action.bank = bank;
        model_search_active = 1;
        model_search_bank = bank;
        model_search_tag = head[7:4];
        model_search_start = model_b_next;
      end
    end else if (t == model_s_next && model_count == due) begin
      bank = -1;
      for (int b = 0; b < 2; b++) if (model_slot[b].valid && model_slot[b].t == t) bank = b;
      if (bank < 0 && !(model_no_bank_valid && model_no_bank_t == t)) begin
        for (int b = 1; b >= 0; b--)
          if (!model_slot[b].valid && !(model_search_active && model_search_bank == b)) bank = b;
        if (bank >= 0) begin
          model_slot[bank] = '{default: 0};
          model_slot[bank].valid = 1;
          model_slot[bank].t = t;
          model_slot[bank].start = model_b_next;
          model_slot[bank].deadline = model_b_next + model_deadline;
        end else begin
          model_no_bank_valid = 1;
          model_no_bank_t = t;
        end
      end
      if (bank >= 0) begin
        action.kind = 0;
        action.bank = bank;
        model_slot[bank].syms |= job_syms(head) | head[173:160];
        model_slot[bank].cap |= head[173:160];
        if (head[1:0] == PDCCH) model_slot[bank].pdcch |= job_syms(head);
        if (head[1:0] == PDSCH) model_slot[bank].pdsch = 1;
        model_slot[bank].jobs++;
      end else begin
        action.kind = 2;
      end
    end else begin
      return;
    end
    void'(model_queue.pop_front());
    expected_actions.push_back(action);
  endtask

  // Advance the model on every clock edge
  always @(posedge clk) begin
    bit accept;
    bit apb_write;
    longint index;

    // Compare the sample outputs registered at the last edge
    if (checking) begin
      if (u_seq.seq_smp_accept !== expect_valid)
        fail($sformatf("sample accepted %b, expected %b", u_seq.seq_smp_accept, expect_valid));
      if (seq_smp_valid !== (expect_valid && !u_seq.seq_drx_hold_fe))
        fail($sformatf(
             "seq_smp_valid %b with snp_fe held %b, expected a sample %b",
             seq_smp_valid,
             u_seq.seq_drx_hold_fe,
             expect_valid
             ));
      if (expect_valid && (seq_smp_index !== expect_index || seq_smp_data !== expect_data))
        fail($sformatf(
             "sample index %0d data %h, expected %0d %h",
             seq_smp_index,
             seq_smp_data,
             expect_index,
             expect_data
             ));
      if (seq_smp_boundary !== expect_boundary)
        fail($sformatf(
             "boundary %b at sample %0d, expected %b",
             seq_smp_boundary,
             seq_smp_index,
             expect_boundary
             ));
      if (seq_commit !== expect_boundary) fail("seq_commit differs from the boundary");
      if (seq_smp_restart !== (expect_boundary && expect_restart))
        fail($sformatf(
             "restart mark %b at sample %0d, expected %b",
             seq_smp_restart,
             seq_smp_index,
             expect_boundary && expect_restart
             ));
      if (seq_smp_sym_start !== expect_sym_start)
        fail($sformatf(
             "symbol start %b at sample %0d, expected %b (symbol %0d)",
             seq_smp_sym_start,
             seq_smp_index,
             expect_sym_start,
             expect_sym
             ));
      if (expect_sym_start && (seq_smp_sym !== 4'(expect_sym) || seq_smp_sym_len !== 10'(expect_len)))
        fail($sformatf(
             "symbol %0d length %0d, expected %0d %0d",
             seq_smp_sym,
             seq_smp_sym_len,
             expect_sym,
             expect_len
             ));
      if (seq_status_set[ST_STROBE_GAP] !== expect_gap) fail("STROBE_GAP pulse differs");
      if (seq_count !== 64'(model_count))
        fail($sformatf("counter %0d, expected %0d", seq_count, model_count));
      if (cfg_timing_d !== model_d_active)
        fail($sformatf("active D %0d, expected %0d", $signed(cfg_timing_d), $signed(model_d_active)
             ));
      if (cfg_window_adv !== model_a_active)
        fail($sformatf("active A %0d, expected %0d", cfg_window_adv, model_a_active));
    end
    expect_valid = 0;
    expect_boundary = 0;
    expect_restart = 0;
    expect_sym_start = 0;
    expect_gap = 0;

    if (!rst_n_sync) begin
      model_count = 0;
      last_accept = -100;
    end else begin
      // Commit at the boundary, before a write that completes in the same cycle
      if (model_commit_due) begin
        model_d_active = model_d_pending;
        model_a_active = model_a_pending;
        model_b_next = model_s_next + model_d_total();
        model_commit_due = 0;
      end

      // Register writes completing at this edge
      apb_write = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;
      if (apb_write) begin
        if (apb_paddr == TIMING) begin
          for (int b = 0; b < 2; b++)
          if (apb_pstrb[b]) model_d_pending[8*b+:8] = apb_pwdata[8*b+:8];
          if (!model_enable) model_d_active = model_d_pending;
        end
        if (apb_paddr == WINDOW && apb_pstrb[0]) begin
          model_a_pending = apb_pwdata[5:0] > 36 ? 36 : apb_pwdata[5:0];
          if (!model_enable) model_a_active = model_a_pending;
        end
        if (apb_paddr == ORIGIN_LO && !model_enable) model_origin[31:0] = apb_pwdata;
        if (apb_paddr == ORIGIN_HI && !model_enable) model_origin[63:32] = apb_pwdata;
        if (apb_paddr == WAKE_LEAD) model_lead = apb_pwdata[11:0];
        if (apb_paddr == TRK_CFG && apb_pstrb[0]) begin
          for (int loop = 0; loop < 4; loop++) model_trk_en[loop] = apb_pwdata[loop];
          if (apb_pwdata[5]) begin
            if (model_enable) begin
              model_clear_pending = 1;
            end else begin
              model_f = 0;
              model_rate = 0;
              model_g = 0;
              model_acc = 0;
            end
          end
        end
        if (apb_paddr == DEADLINE) model_deadline = apb_pwdata[13:0];
        if (apb_paddr == CTRL && apb_pstrb[0]) begin
          if (apb_pwdata[0] && !model_enable) begin
            // First boundary at ORIGIN + D, stepped past the counter
            model_s_next = model_origin;
            while (model_count > model_s_next + model_d_total()) model_s_next += SLOT;
            model_b_next      = model_s_next + model_d_total();
            model_running     = 1;
            model_restart_due = 1;
          end
          if (!apb_pwdata[0]) begin
            model_running = 0;
            model_in_slot = 0;
          end
          model_enable = apb_pwdata[0];
        end
      end

      // Accepted strobes
      accept = trx_strobe && (cycle - last_accept >= 8);
      if (trx_strobe && !accept) expect_gap = 1;
      if (accept) begin
        last_accept = cycle;
        index = model_count;
        model_count++;
        if (model_enable) model_acc += model_rate;
        expect_valid = 1;
        expect_index = index;
        expect_data  = {trx_a1_q, trx_a1_i, trx_a0_q, trx_a0_i};
        if (model_running && index >= model_b_next) begin
          if (index != model_b_next)
            fail($sformatf("boundary %0d expected, sample %0d came", model_b_next, index));
          expect_boundary = 1;
          expect_restart = model_restart_due;
          expect_sym_start = 1;
          expect_sym = 0;
          expect_len = 552;
          boundaries_seen++;
          if (model_restart_due) restarts_seen++;
          model_restart_due = 0;
          boundary_log.push_back(index);
          model_b_cur = index;
          model_in_slot = 1;
          model_sym = 0;
          model_s_next += SLOT;
          model_commit_due = 1;
          begin
            bit starting;
            bit pdsch;
            starting = 0;
            pdsch = 0;
            for (int b = 0; b < 2; b++) begin
              if (model_slot[b].valid && !model_slot[b].started) begin
                starting = 1;
                pdsch = model_slot[b].pdsch;
              end
            end
            model_track_boundary(starting, pdsch);
          end
          for (int b = 0; b < 2; b++) begin
            if (model_slot[b].valid && !model_slot[b].started) begin
              model_slot[b].started = 1;
              model_slot[b].adv = model_a_pending;
            end
          end
        end else if (model_in_slot && model_sym < 13 && index == model_b_cur + OFFSET[model_sym+1]) begin
          model_sym++;
          expect_sym_start = 1;
          expect_sym = model_sym;
          if (model_sym == 13) expect_len = int'((model_b_next - index) % 1024);
          else expect_len = (model_sym == 7) ? 552 : 548;
        end
      end
      if (!model_commit_due) model_dispatch();
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch-side monitor

  always @(posedge clk) begin
    if (checking && (seq_job_valid || seq_event_valid && seq_event_code >= 2)) begin
      action_t action;
      if (expected_actions.size() == 0) begin
        fail("dispatch or rejection with none expected");
      end else begin
        action = expected_actions.pop_front();
        if (seq_job_valid) begin
          dispatched++;
          if (action.kind != 0)
            fail(
                $sformatf(
                "job tag %0d dispatched, expected a rejection (%0d)", seq_job_desc[7:4], action.kind
                ));
          if (seq_job_desc !== action.desc)
            fail($sformatf(
                 "dispatched tag %0d, expected tag %0d", seq_job_desc[7:4], action.desc[7:4]));
          if (seq_job_bank !== 1'(action.bank))
            fail($sformatf(
                 "job tag %0d in bank %0d, expected %0d",
                 seq_job_desc[7:4],
                 seq_job_bank,
                 action.bank
                 ));
          if (seq_job_late !== action.join_late) fail("late flag differs");
          if (!action.join_late && model_count != desc_t(
                  action.desc
              ) + model_d_total() - model_lead)
            fail($sformatf(
                 "job tag %0d dispatched at count %0d, expected %0d",
                 seq_job_desc[7:4],
                 model_count,
                 desc_t(
                     action.desc
                 ) + model_d_total() - model_lead
                 ));
          if (ctx_busy[seq_job_ctx]) fail($sformatf("context %0d given twice", seq_job_ctx));
          ctx_busy[seq_job_ctx] = 1;
          ctx_desc[seq_job_ctx] = seq_job_desc;
          ctx_bank[seq_job_ctx] = seq_job_bank;
          $display("  cycle %0d: count %0d dispatch tag %0d ctx %0d bank %0d%s", cycle, model_count,
                   seq_job_desc[7:4], seq_job_ctx, seq_job_bank, seq_job_late ? " late PDSCH" : "");
        end else begin
          if (seq_event_code == 2) rejected_late++;
          else rejected_no_bank++;
          if (action.kind != seq_event_code - 1)
            fail($sformatf(
                 "rejection code %0d for tag %0d, expected action %0d",
                 seq_event_code,
                 seq_event_tag,
                 action.kind
                 ));
          if (seq_event_tag !== action.desc[7:4]) fail("rejected tag differs");
          if (!seq_event_irq) fail("rejection without interrupt flag");
          $display("  cycle %0d: count %0d reject tag %0d code %0d", cycle, model_count,
                   seq_event_tag, seq_event_code);
        end
      end
    end
    if (checking && seq_bank_alloc && (!seq_job_valid || seq_bank_alloc_id !== seq_job_bank))
      fail("bank allocation without a dispatch to that bank");
  end

  // Check every FFT request against the slot it names
  always @(posedge clk) begin
    if (checking && seq_fft_req_valid && fft_req_ready && !seq_fft_req_search) begin
      int b;
      int l;
      longint unsigned start;
      if (seq_fft_req_rot_inc !== 32'd0 || seq_fft_req_rot_offset !== 12'd0)
        fail("slot request with a derotation");
      if (seq_fft_req_late !== 1'b0) fail("slot request with the late flag");
      b = seq_fft_req_bank;
      l = seq_fft_req_sym;
      start = model_slot[b].start + OFFSET[l] + ((l == 0 || l == 7) ? 40 : 36) - model_slot[b].adv;
      if (!model_slot[b].valid || !model_slot[b].started)
        fail($sformatf("request for idle bank %0d", b));
      if (!model_slot[b].syms[l])
        fail($sformatf("request for symbol %0d outside the slot's union", l));
      if (model_slot[b].requested[l]) fail($sformatf("symbol %0d requested twice", l));
      if (verbose)
        $display(
            "  cycle %0d: count %0d request bank %0d symbol %0d start %h",
            cycle,
            model_count,
            b,
            l,
            seq_fft_req_start
        );
      model_slot[b].requested[l] = 1;
      if (seq_fft_req_start !== 16'(start))
        fail($sformatf("window start %h, expected %h", seq_fft_req_start, 16'(start)));
      if (seq_fft_req_adv !== 6'(model_slot[b].adv)) fail("request advance differs");
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath stand-ins

  bit auto_records = 1'b1;
  bit verbose = 1'b0;
  initial verbose = $test$plusargs("verbose");
  always @(posedge clk)
    if (verbose && fe_sym_valid)
      $display("  cycle %0d: record symbol %0d", cycle, fe_sym_index);
  always @(posedge clk)
    if (verbose && seq_smp_boundary)
      $display("  cycle %0d: boundary %0d slot %0d", cycle, seq_smp_index, seq_slot_count);
  bit auto_done = 1'b1;
  int fft_delay = 60;
  int last_sym = -1;

  // Symbol records a few cycles after each symbol's last sample, except for
  // a symbol that holds a sample listed in record_drop
  longint record_drop[$];
  longint last_sym_first = -1;

  always @(posedge clk) begin
    if (checking && auto_records && seq_smp_sym_start) begin
      automatic int previous = last_sym;
      automatic bit withheld = 1'b0;
      foreach (record_drop[n])
        if (record_drop[n] >= last_sym_first && record_drop[n] < seq_smp_index) withheld = 1'b1;
      if (previous >= 0 && withheld)
        $display("  cycle %0d: record of symbol %0d (samples %0d to %0d) withheld", cycle,
                 previous, last_sym_first, seq_smp_index - 1);
      last_sym = seq_smp_sym;
      last_sym_first = seq_smp_index;
      if (previous >= 0 && !withheld) begin
        fork
          begin
            repeat (3) @(negedge clk);
            fe_sym_valid  <= 1'b1;
            fe_sym_index  <= 4'(previous);
            fe_sym_gain   <= 5'($urandom);
            fe_sym_shift0 <= 4'($urandom);
            fe_sym_shift1 <= 4'($urandom);
            @(negedge clk);
            fe_sym_valid <= 1'b0;
          end
        join_none
      end
    end
  end

  // FFT completion and grid written flags, one completion per cycle in request order
  typedef struct {
    longint due;
    bit search;
    int bank;
    int sym;
  } fft_pending_t;
  fft_pending_t fft_pending[$];

  always @(posedge clk) begin
    if (checking && seq_fft_req_valid && fft_req_ready) begin
      fft_pending_t pending;
      pending.due    = cycle + fft_delay;
      pending.search = seq_fft_req_search;
      pending.bank   = seq_fft_req_bank;
      pending.sym    = seq_fft_req_sym;
      fft_pending.push_back(pending);
      if (pending.search) grid_search_written[16*pending.bank+pending.sym] <= 1'b0;
      else grid_written[14*pending.bank+pending.sym] <= 1'b0;
    end
    if (checking && seq_bank_alloc) begin
      grid_written[14*seq_bank_alloc_id+:14] <= '0;
      grid_search_written[16*seq_bank_alloc_id+:16] <= '0;
    end
  end

  always @(negedge clk) begin
    fft_done_valid <= 1'b0;
    if (fft_pending.size() != 0 && fft_pending[0].due <= cycle) begin
      fft_pending_t pending;
      pending = fft_pending.pop_front();
      fft_done_valid <= 1'b1;
      fft_done_search <= pending.search;
      fft_done_bank <= 1'(pending.bank);
      fft_done_sym <= 4'(pending.sym);
      if (pending.search) grid_search_written[16*pending.bank+pending.sym] <= 1'b1;
      else grid_written[14*pending.bank+pending.sym] <= 1'b1;
    end
  end

  // Finish a job once all its symbols are written
  always @(posedge clk) begin
    if (checking && auto_done) begin
      for (int c = 0; c < 6; c++) begin
        if (ctx_busy[c] && !eq_job_done && !sss_job_done && ctx_desc[c][1:0] != SEARCH) begin
          bit [13:0] syms;
          syms = job_syms(ctx_desc[c]);
          if ((grid_written[14*ctx_bank[c]+:14] & syms) == syms) begin
            finish_job(c, 0);
            break;
          end
        end
      end
    end
  end

  // An SSB job sends its record and its last beat in a random order, in one cycle or apart
  task automatic finish_job(int c, bit flagged);
    ctx_busy[c] = 0;
    if (ctx_desc[c][1:0] == SSB) begin
      fork
        begin
          automatic int order = $urandom_range(0, 2);
          automatic int gap = $urandom_range(1, 4);
          automatic int bank = ctx_bank[c];
          @(negedge clk);
          if (order != 1) begin
            sss_job_done     <= 1'b1;
            sss_job_done_ctx <= 3'(c);
          end
          if (order != 0) begin
            eq_job_done         <= 1'b1;
            eq_job_done_ctx     <= 3'(c);
            eq_job_done_flagged <= 1'b0;
          end
          @(negedge clk);
          sss_job_done <= 1'b0;
          eq_job_done  <= 1'b0;
          if (order != 2) begin
            repeat (gap - 1) @(negedge clk);
            if (order == 0) begin
              eq_job_done         <= 1'b1;
              eq_job_done_ctx     <= 3'(c);
              eq_job_done_flagged <= 1'b0;
            end else begin
              sss_job_done     <= 1'b1;
              sss_job_done_ctx <= 3'(c);
            end
            @(negedge clk);
            sss_job_done <= 1'b0;
            eq_job_done  <= 1'b0;
          end
          if (checking) model_slot[bank].jobs--;
        end
      join_none
      return;
    end
    fork
      begin
        @(negedge clk);
        eq_job_done         <= 1'b1;
        eq_job_done_ctx     <= 3'(c);
        eq_job_done_flagged <= flagged;
        @(negedge clk);
        eq_job_done <= 1'b0;
      end
    join_none
  endtask

  // Count the events the block writes
  int events_written = 0;
  always @(posedge clk) if (seq_event_valid) events_written++;

  // Track finished jobs and released banks
  always @(posedge clk) begin
    if (checking && eq_job_done && ctx_desc[eq_job_done_ctx][1:0] != SSB)
      model_slot[ctx_bank[eq_job_done_ctx]].jobs--;
    if (checking && seq_event_valid && seq_event_code == 0 && model_search_active &&
        seq_event_tag == 4'(model_search_tag))
      model_search_active = 0;
    if (checking && seq_bank_release && !seq_srst && !model_srst_busy &&
        !(model_search_active && seq_bank_release_id == 1'(model_search_bank))) begin
      int b;
      b = seq_bank_release_id;
      if (!model_slot[b].valid) fail($sformatf("release of free bank %0d", b));
      if (!(model_count > model_slot[b].deadline))
        fail($sformatf("bank %0d released before its deadline", b));
      if (model_slot[b].jobs != 0)
        fail($sformatf("bank %0d released with %0d jobs open", b, model_slot[b].jobs));
      if ((model_slot[b].requested & ~grid_written[14*b+:14]) != 0)
        fail("bank released with a write outstanding");
      $display("  cycle %0d: count %0d release bank %0d", cycle, model_count, b);
      model_slot[b].valid = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // APB driver

  int apb_waits;
  bit skip_wait_check = 1'b0;
  bit apb_pending = 1'b0;
  bit apb_request_write;
  logic [11:0] apb_request_addr;
  logic [31:0] apb_request_wdata;
  logic [3:0] apb_request_strb;
  logic [31:0] apb_result;
  bit apb_error;

  // One process drives every access, which keeps the simulation model small
  initial begin
    forever begin
      wait (apb_pending);
      @(negedge clk);
      apb_psel    <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite  <= apb_request_write;
      apb_paddr   <= apb_request_addr;
      apb_pwdata  <= apb_request_wdata;
      apb_pstrb   <= apb_request_strb;
      @(negedge clk);
      apb_penable <= 1'b1;
      apb_waits = 1;
      while (!apb_pready) begin
        @(negedge clk);
        apb_waits++;
      end
      apb_result = apb_prdata;
      apb_error  = apb_pslverr;
      @(posedge clk);
      #1;
      apb_psel    <= 1'b0;
      apb_penable <= 1'b0;
      if (checking && !skip_wait_check && apb_waits != 2)
        fail($sformatf(
             "access to %h took %0d access cycles, expected 2", apb_request_addr, apb_waits));
      apb_pending = 1'b0;
    end
  end

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    apb_request_write = write;
    apb_request_addr  = addr;
    apb_request_wdata = wdata;
    apb_request_strb  = strb;
    apb_pending       = 1'b1;
    wait (!apb_pending);
    rdata = apb_result;
    err   = apb_error;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    apb(1, addr, data, 4'hF, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %h to %h: PSLVERR %b, expected %b", data, addr, err, expect_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    bit err;
    apb(0, addr, 0, 4'h0, data, err);
    if (err !== expect_err)
      fail($sformatf("read of %h: PSLVERR %b, expected %b", addr, err, expect_err));
  endtask

  task automatic check_rd(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected) fail($sformatf("%s: read %h, expected %h", what, data, expected));
  endtask

  // Stage and push one descriptor, checking the outcome against the model
  task automatic push(input logic [191:0] desc, input string what = "");
    int expected;
    int join_bank;
    logic [31:0] rdata;
    logic [31:0] status_before;
    bit err;
    for (int w = 0; w < 6; w++) wr(DESC0 + 12'(4 * w), desc[32*w+:32]);
    rd(STATUS, status_before);
    wr(STATUS, 32'h7);
    expected = model_srst_busy ? OUT_SRST : push_outcome(desc, join_bank);
    apb(1, PUSH, 32'h0, 4'hF, rdata, err);
    if (!model_srst_busy) model_push(desc, expected, join_bank);
    if (err !== (expected != OUT_QUEUED && expected != OUT_JOIN))
      fail($sformatf("push %s: PSLVERR %b, expected outcome %0d", what, err, expected));
    rd(STATUS, rdata);
    for (int bit_index = 0; bit_index < 3; bit_index++) begin
      bit want = (expected == OUT_FULL && bit_index == ST_PUSH_FULL) ||
          (expected == OUT_MALFORMED && bit_index == ST_PUSH_MALFORMED) ||
          (expected == OUT_ORDER && bit_index == ST_PUSH_ORDER);
      if (rdata[bit_index] !== want)
        fail($sformatf("push %s: STATUS %h, expected outcome %0d", what, rdata, expected));
    end
    $display("  cycle %0d: push %s tag %0d outcome %0d", cycle, what, desc[7:4], expected);
  endtask

  // Build a descriptor
  function automatic logic [191:0] make_desc(int kind, int tag, longint unsigned t, int start,
                                             int num, bit [13:0] dmrs = 14'h0004,
                                             bit [13:0] capture = 0);
    /* verilator no_inline_task */
    logic [191:0] desc = '0;
    desc[1:0] = 2'(kind);
    desc[7:4] = 4'(tag);
    desc[21:18] = 4'(start);
    desc[25:22] = 4'(num);
    desc[95:32] = t;
    desc[109:106] = 4'd3;
    desc[114:110] = 5'd0;
    desc[119:115] = 5'd25;
    desc[123:122] = 2'd1;
    desc[158:145] = dmrs;
    desc[173:160] = capture;
    return desc;
  endfunction

  task automatic wait_samples(int samples);
    longint target = model_count + samples;
    while (model_count < target) @(posedge clk);
  endtask

  task automatic wait_count(longint target);
    while (model_count < target) @(posedge clk);
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    checks_armed = 1'b1;
    #2 rst_n = 1'b1;
    model_enable = 0;
    model_running = 0;
    model_restart_due = 0;
    model_in_slot = 0;
    model_d_pending = 0;
    model_d_active = 0;
    model_a_pending = 0;
    model_a_active = 0;
    model_origin = 0;
    model_lead = 0;
    model_deadline = 0;
    model_queue.delete();
    model_last_valid = 0;
    model_slot[0] = '{default: 0};
    model_slot[1] = '{default: 0};
    model_no_bank_valid = 0;
    model_search_active = 0;
    expected_actions.delete();
    foreach (ctx_busy[c]) ctx_busy[c] = 0;
    last_sym = -1;
    repeat (3) @(posedge clk);
  endtask

  // Configure timing and enable
  task automatic start_timing(longint unsigned origin, int d, int lead, int deadline, int adv = 0);
    wr(ORIGIN_LO, origin[31:0]);
    wr(ORIGIN_HI, origin[63:32]);
    wr(TIMING, 32'(d) & 32'hFFFF);
    wr(WINDOW, adv);
    wr(WAKE_LEAD, lead);
    wr(DEADLINE, deadline);
    wr(CTRL, 32'h1);
  endtask

  // Wait until the queue and the expected actions have drained
  task automatic drain(int limit_samples);
    longint stop = model_count + limit_samples;
    while ((model_queue.size() != 0 || expected_actions.size() != 0 || model_slot[0].valid ||
            model_slot[1].valid) && model_count < stop)
      @(posedge clk);
    if (model_count >= stop) fail("jobs did not drain");
  endtask

  `include "tb_seq_meas_tests.svh"
  `include "tb_seq_search_tests.svh"
  `include "tb_seq_track_tests.svh"
  `include "tb_seq_drx_tests.svh"
  `include "tb_seq_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      $display("TEST FAILED: no +test= given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_seq: test %s, seed %0d, cycle limit %0d", test, seed, max_cycles);
    run_test(test);
    repeat (20) @(posedge clk);
    if (expected_actions.size() != 0)
      fail($sformatf("%0d expected dispatch actions never came", expected_actions.size()));
    if (errors == 0) begin
      $display(
          "TEST PASSED: %s after %0d cycles, %0d dispatched, %0d late, %0d no bank, %0d boundaries, %0d restarts",
          test, cycle, dispatched, rejected_late, rejected_no_bank, boundaries_seen, restarts_seen);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
