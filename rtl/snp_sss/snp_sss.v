// SSS and PBCH DMRS detection unit

module snp_sss (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         seq_ram_sleep_sss,
    input  wire         seq_job_valid,
    input  wire [  2:0] seq_job_ctx,
    input  wire         seq_job_bank,
    input  wire [191:0] seq_job_desc,
    input  wire [ 11:0] seq_slot_adv,
    input  wire         seq_search_run,
    input  wire         seq_search_end,
    input  wire         seq_sss_start,
    input  wire [  1:0] seq_sss_cand,
    input  wire [  3:0] seq_sss_gen,
    input  wire [  1:0] seq_sss_root,
    input  wire         seq_sss_bank,
    input  wire [  3:0] seq_sss_slot,
    input  wire [ 31:0] seq_sss_timing,
    input  wire [ 15:0] seq_sss_cfo,
    input  wire [  5:0] seq_sss_adv,
    input  wire [  9:0] cfg_cell_id,
    input  wire [  7:0] cfg_search_margin,
    input  wire [ 27:0] grid_written,
    output wire         sss_grid_req,
    output wire         sss_grid_search,
    output wire         sss_grid_bank,
    output wire [  3:0] sss_grid_sym,
    output wire [  8:0] sss_grid_sc,
    input  wire         grid_sss_gnt,
    input  wire         grid_sss_rvalid,
    input  wire [ 63:0] grid_sss_rdata,
    input  wire [  5:0] grid_sss_rexp0,
    input  wire [  5:0] grid_sss_rexp1,
    input  wire         grid_sss_rflag,
    output wire         sss_cand_done,
    output wire [  1:0] sss_cand_done_cand,
    output wire         sss_lead,
    output wire         sss_meas_valid,
    output wire [127:0] sss_meas_data,
    output wire         sss_job_done,
    output wire [  2:0] sss_job_done_ctx,
    output wire         sss_idle
);

  // Leaders of a burst, identity and shift each
  localparam integer LEADERS = 4;
  localparam integer LEADER_W = 11;

  // Item handed from the control to the datapath
  wire                               sss_item_start;
  wire                               sss_item_bank;
  wire        [                 3:0] sss_item_sym;
  wire        [                 8:0] sss_item_sc;
  wire        [                 1:0] sss_item_nid2;
  wire        [                 8:0] sss_item_nid1;
  wire                               sss_item_search;
  wire        [                 1:0] sss_item_cand;
  wire                               sss_item_fresh;
  wire        [                15:0] sss_item_cfo;
  wire        [                 5:0] sss_item_adv;
  wire                               sss_item_done;

  // Read tags
  wire        [                 1:0] sss_rd_kind;
  wire                               sss_rd_second;
  wire                               sss_rd_last;
  wire        [                 1:0] sss_rd_bits;
  wire                               sss_rd_block_first;
  wire                               sss_rd_block_last;
  wire                               sss_rd_hyp_last;
  wire        [                 2:0] sss_rd_hyp;
  wire        [                 1:0] sss_rd_leader;
  wire                               sss_rd_outside;
  wire                               sss_rd_window_clear;
  wire                               sss_rd_window_zero;

  // Front end results
  wire                               sss_energy_done;
  wire                               sss_product_done;
  wire                               sss_dmrs_done;
  wire signed [                 5:0] sss_exp_ref;
  wire        [                 4:0] sss_norm_shift;
  wire        [                41:0] sss_energy;
  wire                               sss_buf_we;
  wire        [                 8:0] sss_buf_waddr;
  wire        [                31:0] sss_buf_wdata;
  wire        [                 2:0] sss_dmrs_best;
  wire        [                26:0] sss_dmrs_metric;
  wire                               sss_pair_done;
  wire        [                41:0] sss_pair_re;
  wire        [                41:0] sss_pair_im;
  wire                               sss_wrap_done;
  wire signed [                15:0] sss_wrap_cfo;
  wire                               sss_wrap_busy;
  wire                               sss_hyp_valid;
  wire        [                 2:0] sss_hyp_ibar;
  wire        [                 1:0] sss_hyp_leader;
  wire        [                26:0] sss_hyp_d;
  wire        [                41:0] sss_hyp_q_re;
  wire        [                41:0] sss_hyp_q_im;
  wire                               sss_pbch_done;
  wire        [                 2:0] sss_pbch_best;
  wire signed [                19:0] sss_pbch_q_re;
  wire signed [                19:0] sss_pbch_q_im;
  wire                               sss_pbch_lead;
  wire                               sss_pbch_busy;
  wire                               sss_pair_ready;
  wire        [                41:0] sss_pair_pick_re;
  wire        [                41:0] sss_pair_pick_im;
  wire signed [                15:0] sss_meas_fine;
  wire signed [                17:0] sss_meas_total;
  wire        [                63:0] sss_aligned;

  // Read return, registered in snp_sss_read
  wire                               sss_ret_valid;
  wire        [                63:0] sss_ret_data;
  wire        [                 5:0] sss_ret_exp0;
  wire        [                 5:0] sss_ret_exp1;

  // Correlator and measurement results
  wire                               sss_corr_start;
  wire                               sss_corr_done;
  wire signed [                15:0] sss_corr_m1;
  wire signed [                15:0] sss_corr_m2;
  wire        [                 8:0] sss_corr_id1;
  wire        [                 1:0] sss_corr_shift1;
  wire signed [                22:0] sss_corr_c_re;
  wire signed [                22:0] sss_corr_c_im;
  wire signed [                15:0] sss_corr_s_re;
  wire signed [                15:0] sss_corr_s_im;
  wire        [LEADERS*LEADER_W-1:0] sss_corr_leaders;
  wire signed [                22:0] sss_meas_pair_re;
  wire signed [                22:0] sss_meas_pair_im;
  wire                               sss_corr_found;
  wire                               sss_corr_busy;
  wire                               sss_meas_start;
  wire                               sss_meas_done;
  wire signed [                15:0] sss_meas_cfo;
  wire signed [                15:0] sss_meas_rsrp;
  wire signed [                15:0] sss_meas_sinr;
  wire                               sss_read_busy;
  wire                               sss_ctl_idle;
  wire                               sss_search_work;
  wire                               sss_store_sleep;

  snp_sss_ctl u_ctl (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .seq_srst          (seq_srst),
      .seq_job_valid     (seq_job_valid),
      .seq_job_ctx       (seq_job_ctx),
      .seq_job_bank      (seq_job_bank),
      .seq_job_desc      (seq_job_desc),
      .seq_slot_adv      (seq_slot_adv),
      .seq_search_end    (seq_search_end),
      .seq_sss_start     (seq_sss_start),
      .seq_sss_cand      (seq_sss_cand),
      .seq_sss_gen       (seq_sss_gen),
      .seq_sss_root      (seq_sss_root),
      .seq_sss_bank      (seq_sss_bank),
      .seq_sss_slot      (seq_sss_slot),
      .seq_sss_timing    (seq_sss_timing),
      .seq_sss_cfo       (seq_sss_cfo),
      .seq_sss_adv       (seq_sss_adv),
      .cfg_cell_id       (cfg_cell_id),
      .cfg_search_margin (cfg_search_margin),
      .grid_written      (grid_written),
      .sss_item_start    (sss_item_start),
      .sss_item_bank     (sss_item_bank),
      .sss_item_sym      (sss_item_sym),
      .sss_item_sc       (sss_item_sc),
      .sss_item_nid2     (sss_item_nid2),
      .sss_item_nid1     (sss_item_nid1),
      .sss_item_search   (sss_item_search),
      .sss_item_cand     (sss_item_cand),
      .sss_item_fresh    (sss_item_fresh),
      .sss_item_cfo      (sss_item_cfo),
      .sss_item_adv      (sss_item_adv),
      .sss_item_done     (sss_item_done),
      .sss_corr_m1       (sss_corr_m1),
      .sss_corr_m2       (sss_corr_m2),
      .sss_corr_found    (sss_corr_found),
      .sss_corr_id1      (sss_corr_id1),
      .sss_dmrs_best     (sss_dmrs_best),
      .sss_pbch_best     (sss_pbch_best),
      .sss_pbch_lead     (sss_pbch_lead),
      .sss_dmrs_metric   (sss_dmrs_metric),
      .sss_meas_cfo      (sss_wrap_cfo),
      .sss_meas_rsrp     (sss_meas_rsrp),
      .sss_meas_sinr     (sss_meas_sinr),
      .sss_cand_done     (sss_cand_done),
      .sss_cand_done_cand(sss_cand_done_cand),
      .sss_lead          (sss_lead),
      .sss_meas_valid    (sss_meas_valid),
      .sss_meas_data     (sss_meas_data),
      .sss_job_done      (sss_job_done),
      .sss_job_done_ctx  (sss_job_done_ctx),
      .sss_search_work   (sss_search_work),
      .sss_idle          (sss_ctl_idle)
  );

  snp_sss_read #(
      .LEADERS (LEADERS),
      .LEADER_W(LEADER_W)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .seq_srst           (seq_srst),
      .sss_item_start     (sss_item_start),
      .sss_item_bank      (sss_item_bank),
      .sss_item_sym       (sss_item_sym),
      .sss_item_sc        (sss_item_sc),
      .sss_item_nid2      (sss_item_nid2),
      .sss_item_nid1      (sss_item_nid1),
      .sss_item_search    (sss_item_search),
      .sss_item_adv       (sss_item_adv),
      .sss_grid_req       (sss_grid_req),
      .sss_grid_search    (sss_grid_search),
      .sss_grid_bank      (sss_grid_bank),
      .sss_grid_sym       (sss_grid_sym),
      .sss_grid_sc        (sss_grid_sc),
      .grid_sss_gnt       (grid_sss_gnt),
      .grid_sss_rvalid    (grid_sss_rvalid),
      .grid_sss_rdata     (grid_sss_rdata),
      .grid_sss_rexp0     (grid_sss_rexp0),
      .grid_sss_rexp1     (grid_sss_rexp1),
      .sss_ret_valid      (sss_ret_valid),
      .sss_ret_data       (sss_ret_data),
      .sss_ret_exp0       (sss_ret_exp0),
      .sss_ret_exp1       (sss_ret_exp1),
      .sss_rd_kind        (sss_rd_kind),
      .sss_rd_second      (sss_rd_second),
      .sss_rd_last        (sss_rd_last),
      .sss_rd_bits        (sss_rd_bits),
      .sss_rd_block_first (sss_rd_block_first),
      .sss_rd_block_last  (sss_rd_block_last),
      .sss_rd_hyp_last    (sss_rd_hyp_last),
      .sss_rd_hyp         (sss_rd_hyp),
      .sss_rd_leader      (sss_rd_leader),
      .sss_rd_outside     (sss_rd_outside),
      .sss_rd_window_clear(sss_rd_window_clear),
      .sss_rd_window_zero (sss_rd_window_zero),
      .sss_energy_done    (sss_energy_done),
      .sss_product_done   (sss_product_done),
      .sss_dmrs_done      (sss_wrap_done),
      .sss_corr_start     (sss_corr_start),
      .sss_corr_done      (sss_corr_done),
      .sss_corr_id1       (sss_corr_id1),
      .sss_corr_shift1    (sss_corr_shift1),
      .sss_corr_leaders   (sss_corr_leaders),
      .sss_meas_start     (sss_meas_start),
      .sss_meas_done      (sss_meas_done),
      .sss_item_done      (sss_item_done),
      .sss_read_busy      (sss_read_busy)
  );

  snp_sss_front u_front (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .seq_srst           (seq_srst),
      .sss_item_start     (sss_item_start),
      .sss_ret_valid      (sss_ret_valid),
      .sss_ret_data       (sss_ret_data),
      .sss_ret_exp0       (sss_ret_exp0),
      .sss_ret_exp1       (sss_ret_exp1),
      .sss_rd_kind        (sss_rd_kind),
      .sss_rd_second      (sss_rd_second),
      .sss_rd_last        (sss_rd_last),
      .sss_rd_pss_sign    (sss_rd_bits[0]),
      .sss_rd_window_clear(sss_rd_window_clear),
      .sss_rd_window_zero (sss_rd_window_zero),
      .sss_energy_done    (sss_energy_done),
      .sss_product_done   (sss_product_done),
      .sss_exp_ref        (sss_exp_ref),
      .sss_norm_shift     (sss_norm_shift),
      .sss_energy         (sss_energy),
      .sss_buf_we         (sss_buf_we),
      .sss_buf_waddr      (sss_buf_waddr),
      .sss_buf_wdata      (sss_buf_wdata),
      .sss_aligned        (sss_aligned)
  );

  snp_sss_dmrs u_dmrs (
      .clk               (clk),
      .rst_n             (rst_n),
      .test_en           (test_en),
      .seq_srst          (seq_srst),
      .sss_item_start    (sss_item_start),
      .sss_ret_valid     (sss_ret_valid),
      .sss_rd_kind       (sss_rd_kind),
      .sss_rd_last       (sss_rd_last),
      .sss_rd_bits       (sss_rd_bits),
      .sss_rd_block_first(sss_rd_block_first),
      .sss_rd_block_last (sss_rd_block_last),
      .sss_rd_hyp_last   (sss_rd_hyp_last),
      .sss_rd_hyp        (sss_rd_hyp),
      .sss_rd_leader     (sss_rd_leader),
      .sss_rd_outside    (sss_rd_outside),
      .sss_aligned       (sss_aligned),
      .sss_dmrs_done     (sss_dmrs_done),
      .sss_dmrs_best     (sss_dmrs_best),
      .sss_dmrs_metric   (sss_dmrs_metric),
      .sss_pair_done     (sss_pair_done),
      .sss_pair_re       (sss_pair_re),
      .sss_pair_im       (sss_pair_im),
      .sss_hyp_valid     (sss_hyp_valid),
      .sss_hyp_ibar      (sss_hyp_ibar),
      .sss_hyp_leader    (sss_hyp_leader),
      .sss_hyp_d         (sss_hyp_d),
      .sss_hyp_q_re      (sss_hyp_q_re),
      .sss_hyp_q_im      (sss_hyp_q_im)
  );

  snp_sss_pbch #(
      .LEADERS (LEADERS),
      .LEADER_W(LEADER_W)
  ) u_pbch (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .seq_srst         (seq_srst),
      .sss_store_sleep  (sss_store_sleep),
      .sss_item_start   (sss_item_start),
      .sss_item_search  (sss_item_search),
      .sss_item_cand    (sss_item_cand),
      .sss_item_fresh   (sss_item_fresh),
      .sss_corr_done    (sss_corr_done),
      .sss_corr_leaders (sss_corr_leaders),
      .sss_norm_shift   (sss_norm_shift),
      .cfg_search_margin(cfg_search_margin),
      .sss_hyp_valid    (sss_hyp_valid),
      .sss_hyp_ibar     (sss_hyp_ibar),
      .sss_hyp_leader   (sss_hyp_leader),
      .sss_hyp_d        (sss_hyp_d),
      .sss_hyp_q_re     (sss_hyp_q_re),
      .sss_hyp_q_im     (sss_hyp_q_im),
      .sss_pbch_done    (sss_pbch_done),
      .sss_pbch_best    (sss_pbch_best),
      .sss_pbch_q_re    (sss_pbch_q_re),
      .sss_pbch_q_im    (sss_pbch_q_im),
      .sss_pbch_lead    (sss_pbch_lead),
      .sss_pbch_busy    (sss_pbch_busy)
  );

  snp_sss_corr #(
      .LEADERS (LEADERS),
      .LEADER_W(LEADER_W)
  ) u_corr (
      .clk              (clk),
      .rst_n            (rst_n),
      .test_en          (test_en),
      .seq_srst         (seq_srst),
      .seq_ram_sleep_sss(seq_ram_sleep_sss),
      .sss_store_sleep  (sss_store_sleep),
      .sss_buf_we       (sss_buf_we),
      .sss_buf_waddr    (sss_buf_waddr),
      .sss_buf_wdata    (sss_buf_wdata),
      .sss_corr_start   (sss_corr_start),
      .sss_corr_search  (sss_item_search),
      .sss_corr_nid2    (sss_item_nid2),
      .sss_corr_nid1    (sss_item_nid1),
      .sss_corr_cand    (sss_item_cand),
      .sss_corr_fresh   (sss_item_fresh),
      .sss_corr_done    (sss_corr_done),
      .sss_corr_m1      (sss_corr_m1),
      .sss_corr_m2      (sss_corr_m2),
      .sss_corr_id1     (sss_corr_id1),
      .sss_corr_shift1  (sss_corr_shift1),
      .sss_corr_c_re    (sss_corr_c_re),
      .sss_corr_c_im    (sss_corr_c_im),
      .sss_corr_s_re    (sss_corr_s_re),
      .sss_corr_s_im    (sss_corr_s_im),
      .sss_corr_leaders (sss_corr_leaders),
      .sss_corr_found   (sss_corr_found),
      .sss_corr_busy    (sss_corr_busy)
  );

  snp_sss_meas u_meas (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .seq_srst        (seq_srst),
      .sss_meas_start  (sss_meas_start),
      .sss_corr_c_re   (sss_corr_c_re),
      .sss_corr_c_im   (sss_corr_c_im),
      .sss_meas_pair_re(sss_meas_pair_re),
      .sss_meas_pair_im(sss_meas_pair_im),
      .sss_energy      (sss_energy),
      .sss_exp_ref     (sss_exp_ref),
      .sss_norm_shift  (sss_norm_shift),
      .sss_meas_search (sss_item_search),
      .sss_meas_cfo_in (sss_item_cfo),
      .sss_corr_shift1 (sss_corr_shift1),
      .sss_meas_done   (sss_meas_done),
      .sss_meas_cfo    (sss_meas_cfo),
      .sss_meas_rsrp   (sss_meas_rsrp),
      .sss_meas_sinr   (sss_meas_sinr),
      .sss_meas_fine   (sss_meas_fine),
      .sss_meas_total  (sss_meas_total)
  );

  snp_sss_wrap u_wrap (
      .clk           (clk),
      .rst_n         (rst_n),
      .test_en       (test_en),
      .seq_srst      (seq_srst),
      .sss_item_start(sss_item_start),
      .sss_meas_done (sss_meas_done),
      .sss_meas_fine (sss_meas_fine),
      .sss_meas_total(sss_meas_total),
      .sss_pair_done (sss_pair_ready),
      .sss_pair_re   (sss_pair_pick_re),
      .sss_pair_im   (sss_pair_pick_im),
      .sss_wrap_done (sss_wrap_done),
      .sss_wrap_cfo  (sss_wrap_cfo),
      .sss_wrap_busy (sss_wrap_busy)
  );

  // A search takes its phases from the sums over the bursts, an SSB job from its own burst
  assign sss_meas_pair_re = sss_item_search ? {{7{sss_corr_s_re[15]}}, sss_corr_s_re} :
      sss_corr_c_re;
  assign sss_meas_pair_im = sss_item_search ? {{7{sss_corr_s_im[15]}}, sss_corr_s_im} :
      sss_corr_c_im;
  assign sss_pair_ready = sss_item_search ? sss_pbch_done : sss_pair_done;
  assign sss_pair_pick_re = sss_item_search ? {{22{sss_pbch_q_re[19]}}, sss_pbch_q_re} :
      sss_pair_re;
  assign sss_pair_pick_im = sss_item_search ? {{22{sss_pbch_q_im[19]}}, sss_pbch_q_im} :
      sss_pair_im;

  // Keep the metric store awake until the last candidate work of a search is done
  assign sss_store_sleep = !seq_search_run && !sss_search_work || seq_ram_sleep_sss;

  assign sss_idle = sss_ctl_idle && !sss_read_busy && !sss_corr_busy && !sss_wrap_busy &&
      !sss_pbch_busy;

endmodule
