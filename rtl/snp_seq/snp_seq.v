// Sequencer

module snp_seq (
    clk,
    clk_core,
    rst_n,
    test_en,
    trx_strobe,
    trx_a0_i,
    trx_a0_q,
    trx_a1_i,
    trx_a1_q,
    apb_psel,
    csr_enable,
    csr_srst_req,
    csr_push_req,
    csr_push_desc,
    cfg_origin,
    cfg_timing_d,
    cfg_window_adv,
    cfg_wake_lead,
    cfg_deadline,
    cfg_gating,
    cfg_nco_inc,
    cfg_ds_class,
    cfg_trk_freq,
    cfg_trk_sco,
    cfg_trk_timing,
    cfg_trk_ds_class,
    csr_trk_clear,
    cfg_search_bursts,
    cfg_search_period,
    cfg_drx_enable,
    cfg_drx_sleep_lead,
    cfg_drx_lead_fe,
    cfg_drx_lead_fft,
    cfg_drx_lead_pss,
    cfg_drx_lead_trk,
    seq_smp_valid,
    seq_smp_data,
    seq_smp_index,
    seq_smp_sym_start,
    seq_smp_sym,
    seq_smp_sym_len,
    seq_smp_boundary,
    seq_smp_restart,
    seq_smp_skip,
    seq_smp_skip_phase,
    seq_gain_hold,
    seq_commit,
    seq_count,
    seq_push_ack,
    seq_push_status,
    seq_job_valid,
    seq_job_ctx,
    seq_job_bank,
    seq_job_late,
    seq_job_desc,
    seq_slot_adv,
    seq_fft_req_valid,
    fft_req_ready,
    seq_fft_req_start,
    seq_fft_req_bank,
    seq_fft_req_sym,
    seq_fft_req_gain,
    seq_fft_req_shift0,
    seq_fft_req_shift1,
    seq_fft_req_adv,
    seq_fft_req_search,
    seq_fft_req_late,
    seq_fft_req_rot_inc,
    seq_fft_req_rot_offset,
    seq_grid_ramp_valid,
    seq_grid_ramp_bank,
    seq_grid_ramp_sym,
    seq_grid_ramp_delay,
    fft_done_valid,
    fft_done_search,
    fft_done_bank,
    fft_done_sym,
    fft_done_overrun,
    seq_bank_alloc,
    seq_bank_alloc_id,
    seq_bank_release,
    seq_bank_release_id,
    grid_written,
    grid_search_written,
    fe_sym_valid,
    fe_sym_index,
    fe_sym_gain,
    fe_sym_shift0,
    fe_sym_shift1,
    eq_job_done,
    eq_job_done_ctx,
    eq_job_done_flagged,
    seq_search_run,
    seq_search_burst,
    seq_search_burst_num,
    seq_search_end,
    pss_period_done,
    pss_cand_valid,
    pss_cand_timing,
    pss_cand_root,
    pss_cand_cfo,
    pss_cand_gen,
    pss_best,
    seq_sss_start,
    seq_sss_cand,
    seq_sss_gen,
    seq_sss_root,
    seq_sss_bank,
    seq_sss_slot,
    seq_sss_timing,
    seq_sss_cfo,
    seq_sss_adv,
    sss_cand_done,
    sss_cand_done_cand,
    sss_lead,
    sss_job_done,
    sss_job_done_ctx,
    seq_search_status,
    seq_slot_count,
    trk_meas_valid,
    trk_meas_slot,
    trk_meas_freq,
    trk_meas_sco,
    trk_meas_timing,
    trk_freq,
    trk_sco,
    trk_timing_step,
    trk_ds_class,
    seq_nco_inc,
    seq_timing_d,
    seq_ds_class,
    seq_trk_freq,
    seq_trk_sco,
    seq_trk_g,
    seq_srst,
    seq_srst_fe,
    seq_srst_fft,
    seq_srst_grid,
    seq_srst_rs,
    seq_srst_chest,
    seq_srst_eq,
    seq_srst_pss,
    seq_srst_sss,
    seq_srst_trk,
    seq_busy,
    seq_queue_count,
    seq_ctx_used,
    seq_slots,
    seq_event_valid,
    seq_event_code,
    seq_event_tag,
    seq_event_irq,
    seq_status_set,
    fe_idle,
    fe_buf_we,
    fft_idle,
    fft_out_valid,
    chest_ifft_valid,
    grid_idle,
    chest_grid_req,
    eq_grid_req,
    sss_grid_req,
    rs_idle,
    chest_rs_start,
    eq_rs_start,
    chest_idle,
    eq_est_req,
    eq_sym_done,
    eq_idle,
    pss_idle,
    fe_pss_valid,
    sss_idle,
    trk_idle,
    fft_cp_valid,
    fft_out_inverse,
    chest_trk_valid,
    seq_gate_fe,
    seq_gate_fft,
    seq_gate_buf,
    seq_gate_grid,
    seq_gate_rs,
    seq_gate_chest,
    seq_gate_eq,
    seq_gate_csr,
    seq_gate_pss,
    seq_gate_sss,
    seq_gate_trk,
    seq_gate_core,
    seq_buf_sleep,
    seq_ram_sleep,
    seq_gating,
    seq_asleep,
    seq_drx_slept
);

  `include "snp_defs.vh"
  `include "snp_regs.vh"
  `include "snp_seq_defs.vh"

  input wire clk;
  input wire clk_core;
  input wire rst_n;
  input wire test_en;
  input wire trx_strobe;
  input wire [11:0] trx_a0_i;
  input wire [11:0] trx_a0_q;
  input wire [11:0] trx_a1_i;
  input wire [11:0] trx_a1_q;
  input wire apb_psel;
  input wire csr_enable;
  input wire csr_srst_req;
  input wire csr_push_req;
  input wire [SNP_DESC_W-1:0] csr_push_desc;
  input wire [SNP_COUNT_W-1:0] cfg_origin;
  input wire [15:0] cfg_timing_d;
  input wire [SNP_ADV_W-1:0] cfg_window_adv;
  input wire [11:0] cfg_wake_lead;
  input wire [13:0] cfg_deadline;
  input wire cfg_gating;
  input wire [SNP_PHASE_W-1:0] cfg_nco_inc;
  input wire [1:0] cfg_ds_class;
  input wire cfg_trk_freq;
  input wire cfg_trk_sco;
  input wire cfg_trk_timing;
  input wire cfg_trk_ds_class;
  input wire csr_trk_clear;
  input wire [3:0] cfg_search_bursts;
  input wire [20:0] cfg_search_period;
  input wire cfg_drx_enable;
  input wire [23:0] cfg_drx_sleep_lead;
  input wire [15:0] cfg_drx_lead_fe;
  input wire [15:0] cfg_drx_lead_fft;
  input wire [15:0] cfg_drx_lead_pss;
  input wire [15:0] cfg_drx_lead_trk;
  output wire seq_smp_valid;
  output wire [47:0] seq_smp_data;
  output wire [SNP_COUNT_W-1:0] seq_smp_index;
  output wire seq_smp_sym_start;
  output wire [SNP_SYM_W-1:0] seq_smp_sym;
  output wire [9:0] seq_smp_sym_len;
  output wire seq_smp_boundary;
  output wire seq_smp_restart;
  output wire [9:0] seq_smp_skip;
  output wire [31:0] seq_smp_skip_phase;
  output wire seq_gain_hold;
  output wire seq_commit;
  output wire [SNP_COUNT_W-1:0] seq_count;
  output wire seq_push_ack;
  output wire [1:0] seq_push_status;
  output wire seq_job_valid;
  output wire [SNP_JOB_CTX_W-1:0] seq_job_ctx;
  output wire seq_job_bank;
  output wire seq_job_late;
  output wire [SNP_DESC_W-1:0] seq_job_desc;
  output wire [SNP_BANKS*SNP_ADV_W-1:0] seq_slot_adv;
  output wire seq_fft_req_valid;
  input wire fft_req_ready;
  output wire [15:0] seq_fft_req_start;
  output wire seq_fft_req_bank;
  output wire [SNP_SYM_W-1:0] seq_fft_req_sym;
  output wire [SNP_GAIN_W-1:0] seq_fft_req_gain;
  output wire [SNP_SHIFT_W-1:0] seq_fft_req_shift0;
  output wire [SNP_SHIFT_W-1:0] seq_fft_req_shift1;
  output wire [SNP_ADV_W-1:0] seq_fft_req_adv;
  output wire seq_fft_req_search;
  output wire seq_fft_req_late;
  output wire [SNP_PHASE_W-1:0] seq_fft_req_rot_inc;
  output wire [SNP_ROT_OFFSET_W-1:0] seq_fft_req_rot_offset;
  output wire seq_grid_ramp_valid;
  output wire seq_grid_ramp_bank;
  output wire [3:0] seq_grid_ramp_sym;
  output wire [21:0] seq_grid_ramp_delay;
  input wire fft_done_valid;
  input wire fft_done_search;
  input wire fft_done_bank;
  input wire [SNP_SYM_W-1:0] fft_done_sym;
  input wire fft_done_overrun;
  output wire seq_bank_alloc;
  output wire seq_bank_alloc_id;
  output wire seq_bank_release;
  output wire seq_bank_release_id;
  input wire [SNP_BANKS*SNP_SYMBOLS-1:0] grid_written;
  input wire [SNP_SEARCH_WRITTEN_W-1:0] grid_search_written;
  input wire fe_sym_valid;
  input wire [SNP_SYM_W-1:0] fe_sym_index;
  input wire [SNP_GAIN_W-1:0] fe_sym_gain;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift0;
  input wire [SNP_SHIFT_W-1:0] fe_sym_shift1;
  input wire eq_job_done;
  input wire [SNP_JOB_CTX_W-1:0] eq_job_done_ctx;
  input wire eq_job_done_flagged;
  output wire seq_search_run;
  output wire seq_search_burst;
  output wire [3:0] seq_search_burst_num;
  output wire seq_search_end;
  input wire pss_period_done;
  input wire [SNP_CAND_VALID_BUS_W-1:0] pss_cand_valid;
  input wire [SNP_CAND_TIMING_BUS_W-1:0] pss_cand_timing;
  input wire [SNP_CAND_ROOT_BUS_W-1:0] pss_cand_root;
  input wire [SNP_COUNT_W-1:0] pss_cand_cfo;
  input wire [SNP_CAND_GEN_BUS_W-1:0] pss_cand_gen;
  input wire [SNP_CAND_W-1:0] pss_best;
  output wire seq_sss_start;
  output wire [SNP_CAND_W-1:0] seq_sss_cand;
  output wire [SNP_GEN_W-1:0] seq_sss_gen;
  output wire [1:0] seq_sss_root;
  output wire seq_sss_bank;
  output wire [SNP_SEARCH_SLOT_W-1:0] seq_sss_slot;
  output wire [31:0] seq_sss_timing;
  output wire [SNP_CFO_W-1:0] seq_sss_cfo;
  output wire [SNP_ADV_W-1:0] seq_sss_adv;
  input wire sss_cand_done;
  input wire [SNP_CAND_W-1:0] sss_cand_done_cand;
  input wire sss_lead;
  input wire sss_job_done;
  input wire [SNP_JOB_CTX_W-1:0] sss_job_done_ctx;
  output wire [SNP_SEARCH_STATUS_W-1:0] seq_search_status;
  output wire [SNP_SLOT_COUNT_W-1:0] seq_slot_count;
  input wire trk_meas_valid;
  input wire [13:0] trk_meas_slot;
  input wire trk_meas_freq;
  input wire trk_meas_sco;
  input wire trk_meas_timing;
  input wire [31:0] trk_freq;
  input wire [31:0] trk_sco;
  input wire [7:0] trk_timing_step;
  input wire [1:0] trk_ds_class;
  output wire [SNP_PHASE_W-1:0] seq_nco_inc;
  output wire [15:0] seq_timing_d;
  output wire [1:0] seq_ds_class;
  output wire [31:0] seq_trk_freq;
  output wire [31:0] seq_trk_sco;
  output wire [15:0] seq_trk_g;
  output wire seq_srst;
  output wire seq_srst_fe;
  output wire seq_srst_fft;
  output wire seq_srst_grid;
  output wire seq_srst_rs;
  output wire seq_srst_chest;
  output wire seq_srst_eq;
  output wire seq_srst_pss;
  output wire seq_srst_sss;
  output wire seq_srst_trk;
  output wire seq_busy;
  output wire [SNP_QUEUE_W-1:0] seq_queue_count;
  output wire [2:0] seq_ctx_used;
  output wire [1:0] seq_slots;
  output wire seq_event_valid;
  output wire [3:0] seq_event_code;
  output wire [3:0] seq_event_tag;
  output wire seq_event_irq;
  output wire [9:0] seq_status_set;
  input wire fe_idle;
  input wire fe_buf_we;
  input wire fft_idle;
  input wire fft_out_valid;
  input wire chest_ifft_valid;
  input wire grid_idle;
  input wire chest_grid_req;
  input wire eq_grid_req;
  input wire sss_grid_req;
  input wire rs_idle;
  input wire chest_rs_start;
  input wire eq_rs_start;
  input wire chest_idle;
  input wire eq_est_req;
  input wire eq_sym_done;
  input wire eq_idle;
  input wire pss_idle;
  input wire fe_pss_valid;
  input wire sss_idle;
  input wire trk_idle;
  input wire fft_cp_valid;
  input wire fft_out_inverse;
  input wire chest_trk_valid;
  output wire seq_gate_fe;
  output wire seq_gate_fft;
  output wire seq_gate_buf;
  output wire seq_gate_grid;
  output wire seq_gate_rs;
  output wire seq_gate_chest;
  output wire seq_gate_eq;
  output wire seq_gate_csr;
  output wire seq_gate_pss;
  output wire seq_gate_sss;
  output wire seq_gate_trk;
  output wire seq_gate_core;
  output wire seq_buf_sleep;
  output wire [SNP_RAM_GROUPS-1:0] seq_ram_sleep;
  output wire seq_gating;
  output wire seq_asleep;
  output wire [31:0] seq_drx_slept;



  wire [          63:0] seq_nominal_next;
  wire [          63:0] seq_boundary_next;
  wire [          63:0] seq_dispatch_time;
  wire                  seq_time_settled;
  wire                  seq_strobe_gap;
  wire                  seq_queue_pop;
  wire                  seq_head_valid;
  wire [SNP_DESC_W-1:0] seq_head_desc;
  wire                  seq_late_valid;
  wire                  seq_late_bank;
  wire [SNP_DESC_W-1:0] seq_late_desc;
  wire [           1:0] seq_slot_open;
  wire [         127:0] seq_slot_t;
  wire [          27:0] seq_slot_capture;
  wire [          27:0] seq_slot_pdcch_syms;
  wire [           1:0] seq_slot_pdsch;
  wire                  seq_push_full;
  wire                  seq_push_malformed;
  wire                  seq_push_order;
  wire                  seq_job_late_set;
  wire                  seq_job_no_bank_set;
  wire                  seq_jobs_active;
  wire                  seq_requests_pending;
  reg                   seq_overrun_set;
  wire                  seq_search_active;
  wire                  seq_search_sss_take;
  wire                  seq_search_release;
  wire                  seq_search_bank;
  wire                  seq_nco_hold;
  wire [         127:0] seq_search_rot_inc;
  wire                  seq_search_done;
  wire [           2:0] seq_search_ctx;
  wire                  seq_search_go;
  wire [           2:0] seq_search_go_ctx;
  wire [          63:0] seq_search_go_start;
  wire                  seq_search_go_bank;
  wire [           3:0] seq_cand_lock;
  wire                  seq_req_room;
  wire                  seq_slot_starting;
  wire                  seq_slot_starting_pdsch;
  wire                  seq_meas_missing;
  wire                  seq_search_req_push;
  wire [          15:0] seq_search_req_start;
  wire                  seq_search_req_late;
  wire [           3:0] seq_search_req_sym;
  wire [           4:0] seq_search_req_gain;
  wire [           3:0] seq_search_req_shift0;
  wire [           3:0] seq_search_req_shift1;

  // Soft reset sequence and one registered copy per unit
  localparam integer SEQ_SRST_COPIES = 13;
  localparam integer SEQ_COPY_CSR = 0;
  localparam integer SEQ_COPY_FE = 1;
  localparam integer SEQ_COPY_FFT = 2;
  localparam integer SEQ_COPY_GRID = 3;
  localparam integer SEQ_COPY_RS = 4;
  localparam integer SEQ_COPY_CHEST = 5;
  localparam integer SEQ_COPY_EQ = 6;
  localparam integer SEQ_COPY_PSS = 7;
  localparam integer SEQ_COPY_SSS = 8;
  localparam integer SEQ_COPY_TRK = 9;
  localparam integer SEQ_COPY_QUEUE = 10;
  localparam integer SEQ_COPY_SLOT = 11;
  localparam integer SEQ_COPY_SEARCH = 12;

  wire [SEQ_SRST_COPIES-1:0] seq_srst_copy;
  wire                       seq_srst_first;
  wire                       seq_srst_busy;

  snp_seq_srst #(
      .COPIES(SEQ_SRST_COPIES)
  ) u_srst (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_srst_req  (csr_srst_req),
      .seq_srst_copy (seq_srst_copy),
      .seq_srst_first(seq_srst_first),
      .seq_srst_busy (seq_srst_busy)
  );

  assign seq_srst       = seq_srst_copy[SEQ_COPY_CSR];
  assign seq_srst_fe    = seq_srst_copy[SEQ_COPY_FE];
  assign seq_srst_fft   = seq_srst_copy[SEQ_COPY_FFT];
  assign seq_srst_grid  = seq_srst_copy[SEQ_COPY_GRID];
  assign seq_srst_rs    = seq_srst_copy[SEQ_COPY_RS];
  assign seq_srst_chest = seq_srst_copy[SEQ_COPY_CHEST];
  assign seq_srst_eq    = seq_srst_copy[SEQ_COPY_EQ];
  assign seq_srst_pss   = seq_srst_copy[SEQ_COPY_PSS];
  assign seq_srst_sss   = seq_srst_copy[SEQ_COPY_SSS];
  assign seq_srst_trk   = seq_srst_copy[SEQ_COPY_TRK];

  wire       seq_smp_accept;

  // Register writes land at the end of an access, and the strobe-clocked
  // group recomputes from them over the next two cycles
  reg  [1:0] seq_access_tail;
  reg        seq_smp_accept_q;
  reg        seq_core_ran;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_access_tail  <= 2'd0;
      seq_smp_accept_q <= 1'b0;
      seq_core_ran     <= 1'b0;
    end else begin
      seq_access_tail  <= {seq_access_tail[0], apb_psel};
      seq_smp_accept_q <= seq_smp_accept;
      seq_core_ran     <= seq_gate_core;
    end
  end

  // clk_core edges at the start and at the end of this cycle
  wire seq_core_steady = seq_core_ran && seq_gate_core;

  wire seq_config_open = apb_psel || seq_access_tail != 2'd0;
  wire seq_smp_window;
  wire [3:0] seq_window_sym;
  wire seq_req_push_slot;
  wire seq_req_push_bank;
  wire [21:0] seq_slot_ramp;

  snp_seq_time u_time (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .trx_strobe       (trx_strobe),
      .trx_a0_i         (trx_a0_i),
      .trx_a0_q         (trx_a0_q),
      .trx_a1_i         (trx_a1_i),
      .trx_a1_q         (trx_a1_q),
      .csr_enable       (csr_enable),
      .cfg_origin       (cfg_origin),
      .cfg_timing_d     (seq_timing_d),
      .cfg_wake_lead    (cfg_wake_lead),
      .seq_time_open    (seq_config_open),
      .cfg_window_adv   (cfg_window_adv),
      .seq_smp_valid    (seq_smp_accept),
      .seq_smp_data     (seq_smp_data),
      .seq_smp_index    (seq_smp_index),
      .seq_smp_sym_start(seq_smp_sym_start),
      .seq_smp_sym      (seq_smp_sym),
      .seq_smp_sym_len  (seq_smp_sym_len),
      .seq_smp_boundary (seq_smp_boundary),
      .seq_smp_restart  (seq_smp_restart),
      .seq_smp_window   (seq_smp_window),
      .seq_window_sym   (seq_window_sym),
      .seq_count        (seq_count),
      .seq_strobe_gap   (seq_strobe_gap),
      .seq_nominal_next (seq_nominal_next),
      .seq_boundary_next(seq_boundary_next),
      .seq_dispatch_time(seq_dispatch_time),
      .seq_time_settled (seq_time_settled)
  );

  assign seq_commit = seq_smp_boundary;

  snp_seq_queue u_queue (
      .clk                (clk_core),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .seq_clear          (seq_srst_copy[SEQ_COPY_QUEUE]),
      .csr_push_req       (csr_push_req),
      .csr_push_desc      (csr_push_desc),
      .seq_slot_open      (seq_slot_open),
      .seq_slot_t         (seq_slot_t),
      .seq_slot_capture   (seq_slot_capture),
      .seq_slot_pdcch_syms(seq_slot_pdcch_syms),
      .seq_slot_pdsch     (seq_slot_pdsch),
      .seq_queue_pop      (seq_queue_pop),
      .seq_push_ack       (seq_push_ack),
      .seq_push_status    (seq_push_status),
      .seq_late_valid     (seq_late_valid),
      .seq_late_bank      (seq_late_bank),
      .seq_late_desc      (seq_late_desc),
      .seq_head_valid     (seq_head_valid),
      .seq_head_desc      (seq_head_desc),
      .seq_queue_count    (seq_queue_count),
      .seq_push_full      (seq_push_full),
      .seq_push_malformed (seq_push_malformed),
      .seq_push_order     (seq_push_order)
  );

  snp_seq_slot u_slot (
      .clk                    (clk_core),
      .rst_n                  (rst_n),
      .test_en                (test_en),
      .seq_srst               (seq_srst_copy[SEQ_COPY_SLOT]),
      .seq_srst_first         (seq_srst_first),
      .seq_count              (seq_count),
      .seq_nominal_next       (seq_nominal_next),
      .seq_boundary_next      (seq_boundary_next),
      .seq_dispatch_time      (seq_dispatch_time),
      .seq_time_settled       (seq_time_settled),
      .seq_core_steady        (seq_core_steady),
      .seq_smp_valid          (seq_smp_accept),
      .seq_smp_boundary       (seq_smp_boundary),
      .seq_smp_sym_start      (seq_smp_sym_start),
      .seq_smp_sym            (seq_smp_sym),
      .cfg_window_adv         (cfg_window_adv),
      .cfg_deadline           (cfg_deadline),
      .seq_head_valid         (seq_head_valid),
      .seq_head_desc          (seq_head_desc),
      .seq_queue_pop          (seq_queue_pop),
      .seq_late_valid         (seq_late_valid),
      .seq_late_bank          (seq_late_bank),
      .seq_late_desc          (seq_late_desc),
      .seq_slot_open          (seq_slot_open),
      .seq_slot_t             (seq_slot_t),
      .seq_slot_capture       (seq_slot_capture),
      .seq_slot_pdcch_syms    (seq_slot_pdcch_syms),
      .seq_slot_pdsch         (seq_slot_pdsch),
      .seq_job_valid          (seq_job_valid),
      .seq_job_ctx            (seq_job_ctx),
      .seq_job_bank           (seq_job_bank),
      .seq_job_late           (seq_job_late),
      .seq_job_desc           (seq_job_desc),
      .seq_slot_adv           (seq_slot_adv),
      .seq_bank_alloc         (seq_bank_alloc),
      .seq_bank_alloc_id      (seq_bank_alloc_id),
      .seq_bank_release       (seq_bank_release),
      .seq_bank_release_id    (seq_bank_release_id),
      .grid_written           (grid_written),
      .fe_sym_valid           (fe_sym_valid),
      .fe_sym_index           (fe_sym_index),
      .fe_sym_gain            (fe_sym_gain),
      .fe_sym_shift0          (fe_sym_shift0),
      .fe_sym_shift1          (fe_sym_shift1),
      .seq_fft_req_valid      (seq_fft_req_valid),
      .fft_req_ready          (fft_req_ready),
      .seq_fft_req_start      (seq_fft_req_start),
      .seq_fft_req_bank       (seq_fft_req_bank),
      .seq_fft_req_sym        (seq_fft_req_sym),
      .seq_fft_req_gain       (seq_fft_req_gain),
      .seq_fft_req_shift0     (seq_fft_req_shift0),
      .seq_fft_req_shift1     (seq_fft_req_shift1),
      .seq_fft_req_adv        (seq_fft_req_adv),
      .seq_fft_req_search     (seq_fft_req_search),
      .seq_fft_req_late       (seq_fft_req_late),
      .seq_fft_req_rot_inc    (seq_fft_req_rot_inc),
      .seq_fft_req_rot_offset (seq_fft_req_rot_offset),
      .fft_done_valid         (fft_done_valid),
      .fft_done_search        (fft_done_search),
      .fft_done_bank          (fft_done_bank),
      .eq_job_done            (eq_job_done),
      .eq_job_done_ctx        (eq_job_done_ctx),
      .eq_job_done_flagged    (eq_job_done_flagged),
      .sss_job_done           (sss_job_done),
      .sss_job_done_ctx       (sss_job_done_ctx),
      .seq_search_active      (seq_search_active),
      .seq_search_bank        (seq_search_bank),
      .seq_search_sss_take    (seq_search_sss_take),
      .seq_search_release     (seq_search_release),
      .seq_search_done        (seq_search_done),
      .seq_search_ctx         (seq_search_ctx),
      .seq_search_req_push    (seq_search_req_push),
      .seq_search_req_start   (seq_search_req_start),
      .seq_search_req_late    (seq_search_req_late),
      .seq_search_req_sym     (seq_search_req_sym),
      .seq_search_req_gain    (seq_search_req_gain),
      .seq_search_req_shift0  (seq_search_req_shift0),
      .seq_search_req_shift1  (seq_search_req_shift1),
      .seq_search_rot_inc     (seq_search_rot_inc),
      .seq_search_go          (seq_search_go),
      .seq_search_go_ctx      (seq_search_go_ctx),
      .seq_search_go_start    (seq_search_go_start),
      .seq_search_go_bank     (seq_search_go_bank),
      .seq_req_room           (seq_req_room),
      .seq_req_push_slot      (seq_req_push_slot),
      .seq_req_push_bank      (seq_req_push_bank),
      .seq_slot_starting      (seq_slot_starting),
      .seq_slot_starting_pdsch(seq_slot_starting_pdsch),
      .seq_event_valid        (seq_event_valid),
      .seq_event_code         (seq_event_code),
      .seq_event_tag          (seq_event_tag),
      .seq_event_irq          (seq_event_irq),
      .seq_job_late_set       (seq_job_late_set),
      .seq_job_no_bank_set    (seq_job_no_bank_set),
      .seq_ctx_used           (seq_ctx_used),
      .seq_slots              (seq_slots),
      .seq_jobs_active        (seq_jobs_active),
      .seq_requests_pending   (seq_requests_pending)
  );

  snp_seq_search u_search (
      .clk                  (clk_core),
      .rst_n                (rst_n),
      .test_en              (test_en),
      .seq_srst             (seq_srst_copy[SEQ_COPY_SEARCH]),
      .seq_smp_valid        (seq_smp_accept),
      .seq_count            (seq_count),
      .seq_smp_index        (seq_smp_index[31:0]),
      .seq_smp_sym_start    (seq_smp_sym_start),
      .seq_smp_sym          (seq_smp_sym),
      .seq_smp_sym_len      (seq_smp_sym_len),
      .cfg_window_adv       (cfg_window_adv),
      .cfg_search_bursts    (cfg_search_bursts),
      .cfg_search_period    (cfg_search_period),
      .seq_nco_inc          (seq_nco_inc),
      .seq_search_go        (seq_search_go),
      .seq_search_go_ctx    (seq_search_go_ctx),
      .seq_search_go_start  (seq_search_go_start),
      .seq_search_go_bank   (seq_search_go_bank),
      .fe_sym_valid         (fe_sym_valid),
      .fe_sym_index         (fe_sym_index),
      .fe_sym_gain          (fe_sym_gain),
      .fe_sym_shift0        (fe_sym_shift0),
      .fe_sym_shift1        (fe_sym_shift1),
      .pss_period_done      (pss_period_done),
      .pss_cand_valid       (pss_cand_valid),
      .pss_cand_timing      (pss_cand_timing),
      .pss_cand_root        (pss_cand_root),
      .pss_cand_cfo         (pss_cand_cfo),
      .pss_cand_gen         (pss_cand_gen),
      .pss_best             (pss_best),
      .sss_cand_done        (sss_cand_done),
      .sss_cand_done_cand   (sss_cand_done_cand),
      .sss_lead             (sss_lead),
      .sss_job_done         (sss_job_done),
      .sss_job_done_ctx     (sss_job_done_ctx),
      .fft_done_valid       (fft_done_valid),
      .fft_done_search      (fft_done_search),
      .fft_done_bank        (fft_done_bank),
      .fft_done_sym         (fft_done_sym),
      .grid_search_written  (grid_search_written),
      .seq_req_room         (seq_req_room),
      .seq_search_active    (seq_search_active),
      .seq_search_bank      (seq_search_bank),
      .seq_search_sss_take  (seq_search_sss_take),
      .seq_search_run       (seq_search_run),
      .seq_search_burst     (seq_search_burst),
      .seq_search_burst_num (seq_search_burst_num),
      .seq_search_end       (seq_search_end),
      .seq_cand_lock        (seq_cand_lock),
      .seq_sss_start        (seq_sss_start),
      .seq_sss_cand         (seq_sss_cand),
      .seq_sss_gen          (seq_sss_gen),
      .seq_sss_root         (seq_sss_root),
      .seq_sss_bank         (seq_sss_bank),
      .seq_sss_slot         (seq_sss_slot),
      .seq_sss_timing       (seq_sss_timing),
      .seq_sss_cfo          (seq_sss_cfo),
      .seq_sss_adv          (seq_sss_adv),
      .seq_nco_hold         (seq_nco_hold),
      .seq_gain_hold        (seq_gain_hold),
      .seq_search_status    (seq_search_status),
      .seq_search_req_push  (seq_search_req_push),
      .seq_search_req_start (seq_search_req_start),
      .seq_search_req_late  (seq_search_req_late),
      .seq_search_req_sym   (seq_search_req_sym),
      .seq_search_req_gain  (seq_search_req_gain),
      .seq_search_req_shift0(seq_search_req_shift0),
      .seq_search_req_shift1(seq_search_req_shift1),
      .seq_search_rot_inc   (seq_search_rot_inc),
      .seq_search_release   (seq_search_release),
      .seq_search_done      (seq_search_done),
      .seq_search_ctx       (seq_search_ctx)
  );


  // Clock the loops on the sample, the cycle after it, a measurement or a
  // clear, and in every cycle while the block is disabled
  wire seq_track_load = seq_smp_accept || seq_smp_accept_q || trk_meas_valid || csr_trk_clear ||
      !csr_enable;
  wire seq_track_clk;

  snp_clk_gate u_gate_track (
      .clk    (clk),
      .en     (seq_track_load),
      .test_en(test_en),
      .gclk   (seq_track_clk)
  );

  snp_seq_track u_track (
      .clk                    (seq_track_clk),
      .rst_n                  (rst_n),
      .csr_enable             (csr_enable),
      .seq_smp_valid          (seq_smp_accept),
      .seq_smp_boundary       (seq_smp_boundary),
      .seq_smp_window         (seq_smp_window),
      .seq_window_sym         (seq_window_sym),
      .seq_ramp_sym           (fe_sym_index),
      .seq_slot_starting      (seq_slot_starting),
      .seq_slot_starting_pdsch(seq_slot_starting_pdsch),
      .cfg_nco_inc            (cfg_nco_inc),
      .seq_nco_hold           (seq_nco_hold),
      .cfg_timing_d           (cfg_timing_d),
      .cfg_ds_class           (cfg_ds_class),
      .cfg_trk_freq           (cfg_trk_freq),
      .cfg_trk_sco            (cfg_trk_sco),
      .cfg_trk_timing         (cfg_trk_timing),
      .cfg_trk_ds_class       (cfg_trk_ds_class),
      .csr_trk_clear          (csr_trk_clear),
      .trk_meas_valid         (trk_meas_valid),
      .trk_meas_slot          (trk_meas_slot),
      .trk_meas_freq          (trk_meas_freq),
      .trk_meas_sco           (trk_meas_sco),
      .trk_meas_timing        (trk_meas_timing),
      .trk_freq               (trk_freq),
      .trk_sco                (trk_sco),
      .trk_timing_step        (trk_timing_step),
      .trk_ds_class           (trk_ds_class),
      .seq_slot_count         (seq_slot_count),
      .seq_nco_inc            (seq_nco_inc),
      .seq_timing_d           (seq_timing_d),
      .seq_ds_class           (seq_ds_class),
      .seq_trk_freq           (seq_trk_freq),
      .seq_trk_sco            (seq_trk_sco),
      .seq_trk_g              (seq_trk_g),
      .seq_meas_missing       (seq_meas_missing),
      .seq_ramp_delay         (seq_slot_ramp)
  );

  // Delay ramp of every pushed slot request; search windows take none
  assign seq_grid_ramp_valid = seq_req_push_slot;
  assign seq_grid_ramp_bank  = seq_req_push_bank;
  assign seq_grid_ramp_sym   = fe_sym_index;
  assign seq_grid_ramp_delay = seq_slot_ramp;

  // Register the FFT overrun flag with the other status pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_overrun_set <= 1'b0;
    end else begin
      seq_overrun_set <= fft_done_valid && fft_done_overrun;
    end
  end

  // Collect status pulses
  assign seq_status_set[SNP_ST_PUSH_FULL_BIT]      = seq_push_full;
  assign seq_status_set[SNP_ST_PUSH_MALFORMED_BIT] = seq_push_malformed;
  assign seq_status_set[SNP_ST_PUSH_ORDER_BIT]     = seq_push_order;
  assign seq_status_set[SNP_ST_JOB_LATE_BIT]       = seq_job_late_set;
  assign seq_status_set[SNP_ST_JOB_NO_BANK_BIT]    = seq_job_no_bank_set;
  assign seq_status_set[SNP_ST_FFT_OVERRUN_BIT]    = seq_overrun_set;
  assign seq_status_set[SNP_ST_STROBE_GAP_BIT]     = seq_strobe_gap;
  assign seq_status_set[SNP_ST_MEAS_MISSING_BIT]   = seq_meas_missing;
  assign seq_status_set[SNP_ST_MEAS_OVERFLOW_BIT]  = 1'b0;
  assign seq_status_set[SNP_ST_EVENT_OVERFLOW_BIT] = 1'b0;

  assign seq_busy                                  = seq_queue_count != 4'd0 || seq_jobs_active;

  // DRX sleep and the per-unit wake leads
  wire seq_drx_hold_fe;
  wire seq_drx_hold_pss;
  wire seq_drx_hold_trk;
  wire seq_drx_open_fft;
  wire seq_drx_drain;

  wire seq_job_units_idle = fft_idle && grid_idle && rs_idle && chest_idle && eq_idle && sss_idle &&
      trk_idle;
  wire seq_units_idle = seq_job_units_idle && fe_idle && pss_idle;
  wire seq_core_idle = !seq_jobs_active && !seq_requests_pending && !seq_search_run;

  snp_seq_drx u_drx (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .cfg_gating        (cfg_gating),
      .cfg_drx_enable    (cfg_drx_enable),
      .cfg_drx_sleep_lead(cfg_drx_sleep_lead),
      .cfg_drx_lead_fe   (cfg_drx_lead_fe),
      .cfg_drx_lead_fft  (cfg_drx_lead_fft),
      .cfg_drx_lead_pss  (cfg_drx_lead_pss),
      .cfg_drx_lead_trk  (cfg_drx_lead_trk),
      .cfg_wake_lead     (cfg_wake_lead),
      .seq_timing_d      (seq_timing_d),
      .seq_count         (seq_count),
      .seq_smp_valid     (seq_smp_accept),
      .seq_smp_boundary  (seq_smp_boundary),
      .seq_head_valid    (seq_head_valid),
      .seq_head_t        (seq_head_desc[SNP_DESC_T_LSB+:SNP_DESC_T_W]),
      .seq_queue_pop     (seq_queue_pop),
      .csr_push_req      (csr_push_req),
      .seq_srst_busy     (seq_srst_busy),
      .seq_units_idle    (seq_units_idle),
      .seq_job_units_idle(seq_job_units_idle),
      .seq_core_idle     (seq_core_idle),
      .seq_time_settled  (seq_time_settled),
      .seq_config_open   (seq_config_open),
      .seq_asleep        (seq_asleep),
      .seq_drx_drain     (seq_drx_drain),
      .seq_drx_hold_fe   (seq_drx_hold_fe),
      .seq_drx_hold_pss  (seq_drx_hold_pss),
      .seq_drx_hold_trk  (seq_drx_hold_trk),
      .seq_drx_open_fft  (seq_drx_open_fft),
      .seq_drx_slept     (seq_drx_slept),
      .seq_nco_inc       (seq_nco_inc),
      .seq_smp_skip      (seq_smp_skip),
      .seq_smp_skip_phase(seq_smp_skip_phase)
  );

  // Pass a sample to snp_fe only while DRX does not hold it
  assign seq_smp_valid = seq_smp_accept && !seq_drx_hold_fe;


  // Clock gates and RAM sleep
  snp_seq_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_gating(cfg_gating),
      .seq_srst_busy(seq_srst_busy),
      .apb_psel(apb_psel),
      .csr_push_req(csr_push_req),
      .seq_queue_pop(seq_queue_pop),
      .seq_commit(seq_commit),
      .seq_smp_valid(seq_smp_valid),
      .seq_smp_boundary(seq_smp_boundary),
      .seq_fft_req_valid(seq_fft_req_valid),
      .seq_job_valid(seq_job_valid),
      .seq_bank_alloc(seq_bank_alloc),
      .seq_bank_release(seq_bank_release),
      .seq_grid_ramp_valid(seq_grid_ramp_valid),
      .seq_drx_open_fft(seq_drx_open_fft),
      .seq_drx_hold_pss(seq_drx_hold_pss),
      .seq_drx_hold_trk(seq_drx_hold_trk),
      .seq_search_run(seq_search_run),
      .seq_search_end(seq_search_end),
      .seq_search_active(seq_search_active),
      .seq_sss_start(seq_sss_start),
      .seq_core_idle(seq_core_idle),
      .seq_asleep(seq_asleep),
      .seq_queue_count(seq_queue_count),
      .seq_requests_pending(seq_requests_pending),
      .seq_slots(seq_slots),
      .seq_ctx_used(seq_ctx_used),
      .fe_idle(fe_idle),
      .fe_buf_we(fe_buf_we),
      .fe_pss_valid(fe_pss_valid),
      .fft_idle(fft_idle),
      .fft_out_valid(fft_out_valid),
      .fft_out_inverse(fft_out_inverse),
      .fft_cp_valid(fft_cp_valid),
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
      .eq_job_done(eq_job_done),
      .eq_idle(eq_idle),
      .pss_idle(pss_idle),
      .sss_idle(sss_idle),
      .sss_job_done(sss_job_done),
      .trk_idle(trk_idle),
      .chest_trk_valid(chest_trk_valid),
      .csr_trk_clear(csr_trk_clear),
      .seq_gate_fe(seq_gate_fe),
      .seq_gate_fft(seq_gate_fft),
      .seq_gate_buf(seq_gate_buf),
      .seq_gate_grid(seq_gate_grid),
      .seq_gate_rs(seq_gate_rs),
      .seq_gate_chest(seq_gate_chest),
      .seq_gate_eq(seq_gate_eq),
      .seq_gate_csr(seq_gate_csr),
      .seq_gate_pss(seq_gate_pss),
      .seq_gate_sss(seq_gate_sss),
      .seq_gate_trk(seq_gate_trk),
      .seq_gate_core(seq_gate_core),
      .seq_buf_sleep(seq_buf_sleep),
      .seq_ram_sleep(seq_ram_sleep)
  );

  assign seq_gating = cfg_gating;

endmodule
