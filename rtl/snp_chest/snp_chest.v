// Channel estimator

module snp_chest (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         test_en,
    input  wire         seq_srst,
    input  wire         seq_ram_sleep_chest,
    input  wire         seq_job_valid,
    input  wire [  2:0] seq_job_ctx,
    input  wire         seq_job_bank,
    input  wire         seq_job_late,
    input  wire [191:0] seq_job_desc,
    input  wire [ 11:0] seq_slot_adv,
    input  wire [ 27:0] grid_written,
    output wire         chest_grid_req,
    output wire         chest_grid_bank,
    output wire [  3:0] chest_grid_sym,
    output wire [  8:0] chest_grid_sc,
    input  wire         grid_chest_gnt,
    input  wire         grid_chest_rvalid,
    input  wire [ 63:0] grid_chest_rdata,
    input  wire [  5:0] grid_chest_rexp0,
    input  wire [  5:0] grid_chest_rexp1,
    input  wire         grid_chest_rflag,
    output wire         chest_rs_start,
    output wire [191:0] chest_rs_desc,
    output wire [  3:0] chest_rs_sym,
    output wire         chest_rs_second,
    input  wire         rs_dmrs_valid,
    output wire         chest_rs_ready,
    input  wire [  8:0] rs_dmrs_sc,
    input  wire [  1:0] rs_dmrs_ref,
    input  wire         rs_dmrs_kprime,
    input  wire         rs_dmrs_last,
    input  wire         eq_est_req,
    input  wire [  2:0] eq_est_ctx,
    input  wire [  3:0] eq_est_sym,
    input  wire [  8:0] eq_est_sc,
    output wire         chest_est_rvalid,
    output wire [127:0] chest_est_rdata,
    output wire [ 23:0] chest_est_noise,
    output wire [ 83:0] chest_est_ready,
    output wire [ 83:0] chest_est_early,
    output wire [  8:0] chest_est_fill,
    output wire [ 35:0] chest_ctx_exp,
    input  wire         eq_sym_done,
    input  wire [  2:0] eq_sym_done_ctx,
    input  wire [  3:0] eq_sym_done_sym,
    input  wire         eq_job_done,
    input  wire [  2:0] eq_job_done_ctx,
    input  wire [  1:0] cfg_ds_class,
    input  wire [  1:0] cfg_snr_class,
    input  wire [  9:0] cfg_cell_id,
    input  wire         cfg_trk_ds_enable,
    input  wire [  1:0] trk_ds_class,
    output wire         chest_ifft_valid,
    input  wire         fft_ifft_ready,
    output wire [ 63:0] chest_ifft_data,
    output wire         chest_ifft_last,
    output wire         chest_trk_valid,
    output wire         chest_trk_bank,
    output wire [  3:0] chest_trk_sym,
    output wire [  5:0] chest_trk_exp,
    output wire [ 31:0] chest_trk_freq_re,
    output wire [ 31:0] chest_trk_freq_im,
    output wire [  3:0] chest_trk_freq_delta,
    output wire [ 31:0] chest_trk_time_re,
    output wire [ 31:0] chest_trk_time_im,
    output wire         chest_trk_time_valid,
    output wire [  3:0] chest_trk_time_dist,
    output wire [ 23:0] chest_trk_noise,
    output wire         chest_idle
);

  `include "snp_defs.vh"

  localparam integer LS_DEPTH = 600;
  localparam integer LS_ADDR_W = 10;
  localparam integer LS_WORD_W = 128;

  wire         chest_ram_sleep;

  // Measurement commands
  wire         chest_cmd_valid;
  wire [  3:0] chest_cmd_sym;
  wire         chest_cmd_second;
  wire         chest_cmd_final;
  wire         chest_cmd_first;
  wire [  2:0] chest_cmd_page;
  wire         chest_cmd_bank;
  wire [  5:0] chest_cmd_adv;
  wire [  5:0] chest_cmd_exp;
  wire [191:0] chest_cmd_desc;
  wire         chest_meas_busy;
  wire         chest_meas_exp_valid;
  wire [  5:0] chest_meas_exp;
  wire         chest_meas_done;
  wire [ 23:0] chest_meas_noise;
  wire         chest_meas_noise_valid;
  wire [  5:0] chest_meas_ref_exp;
  wire         chest_ls_valid_s1;
  wire [ 71:0] chest_ls_values_s1;
  wire [  1:0] chest_trk_snr_class;
  wire         chest_trk_busy;
  wire         chest_ifft_busy;

  // Pages
  wire         chest_page_ready;
  wire [  2:0] chest_page_index;
  wire [  2:0] chest_page_ctx;
  wire         chest_page_gen;
  wire [  3:0] chest_page_sym;
  wire [  3:0] chest_page_count;
  wire [  5:0] chest_page_adv;
  wire [ 23:0] chest_page_noise;
  wire         chest_page_pop;

  // Context fields
  wire [  5:0] chest_ctx_active;
  wire [  5:0] chest_ctx_gen;
  wire [ 11:0] chest_ctx_pattern;
  wire [ 11:0] chest_ctx_group;
  wire [ 29:0] chest_ctx_rb_start;
  wire [ 29:0] chest_ctx_rb_num;
  wire [  5:0] chest_ctx_layers;
  wire [  5:0] chest_ctx_doppler;
  wire [ 23:0] chest_ctx_class;
  wire [ 83:0] chest_ctx_est_mask;
  wire [ 83:0] chest_ctx_job_mask;
  wire [ 23:0] chest_ctx_last;
  wire [  5:0] chest_ctx_ssb;
  wire [ 23:0] chest_ctx_sc_offset;
  wire         chest_ready_set;
  wire [  2:0] chest_ready_ctx;
  wire         chest_ready_gen;
  wire [ 13:0] chest_ready_mask;
  wire         chest_ctl_idle;

  // LS buffer
  wire         chest_ls_wr_en;
  wire [  9:0] chest_ls_wr_addr;
  wire [127:0] chest_ls_wr_data;
  wire         chest_meas_ls_rd_en;
  wire [  9:0] chest_meas_ls_rd_addr;
  wire         chest_filt_ls_rd_en;
  wire [  9:0] chest_filt_ls_rd_addr;
  wire [127:0] chest_ls_rd_data;

  // Estimate buffers
  wire [  3:0] chest_buf_free;
  wire [  8:0] chest_est_base;
  wire [ 71:0] chest_buf_noise;
  wire         chest_avg_rd_en;
  wire [  1:0] chest_avg_rd_buf;
  wire [  8:0] chest_avg_rd_addr;
  wire         chest_avg_gnt;
  wire [127:0] chest_avg_rd_data;
  wire         chest_est_wr_en;
  wire [  1:0] chest_est_wr_buf;
  wire [  8:0] chest_est_wr_addr;
  wire [127:0] chest_est_wr_mask;
  wire [127:0] chest_est_wr_data;
  wire         chest_est_alloc;
  wire [  1:0] chest_est_alloc_buf;
  wire         chest_est_open;
  wire         chest_est_done;
  wire         chest_est_discard;
  wire [  2:0] chest_est_ctx;
  wire [  3:0] chest_est_sym;
  wire         chest_est_first;
  wire [  1:0] chest_est_prev;
  wire [  3:0] chest_est_last_user;
  wire [ 23:0] chest_est_noise_new;
  wire         chest_est_hold;
  wire         chest_est_release;
  wire         chest_filt_idle;
  wire         chest_buf_idle;

  snp_chest_ctl u_ctl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (test_en),
      .seq_srst            (seq_srst),
      .seq_job_valid       (seq_job_valid),
      .seq_job_ctx         (seq_job_ctx),
      .seq_job_bank        (seq_job_bank),
      .seq_job_late        (seq_job_late),
      .seq_job_desc        (seq_job_desc),
      .seq_slot_adv        (seq_slot_adv),
      .grid_written        (grid_written),
      .eq_job_done         (eq_job_done),
      .eq_job_done_ctx     (eq_job_done_ctx),
      .cfg_ds_class        (cfg_ds_class),
      .cfg_snr_class       (cfg_snr_class),
      .cfg_trk_ds_enable   (cfg_trk_ds_enable),
      .trk_ds_class        (trk_ds_class),
      .chest_trk_snr_class (chest_trk_snr_class),
      .chest_cmd_valid     (chest_cmd_valid),
      .chest_cmd_sym       (chest_cmd_sym),
      .chest_cmd_second    (chest_cmd_second),
      .chest_cmd_final     (chest_cmd_final),
      .chest_cmd_first     (chest_cmd_first),
      .chest_cmd_page      (chest_cmd_page),
      .chest_cmd_bank      (chest_cmd_bank),
      .chest_cmd_adv       (chest_cmd_adv),
      .chest_cmd_exp       (chest_cmd_exp),
      .chest_cmd_desc      (chest_cmd_desc),
      .chest_meas_busy     (chest_meas_busy),
      .chest_meas_exp_valid(chest_meas_exp_valid),
      .chest_meas_exp      (chest_meas_exp),
      .chest_meas_done     (chest_meas_done),
      .chest_meas_noise    (chest_meas_noise),
      .chest_page_ready    (chest_page_ready),
      .chest_page_index    (chest_page_index),
      .chest_page_ctx      (chest_page_ctx),
      .chest_page_gen      (chest_page_gen),
      .chest_page_sym      (chest_page_sym),
      .chest_page_count    (chest_page_count),
      .chest_page_adv      (chest_page_adv),
      .chest_page_noise    (chest_page_noise),
      .chest_page_pop      (chest_page_pop),
      .chest_buf_free      (chest_buf_free),
      .chest_ctx_active    (chest_ctx_active),
      .chest_ctx_gen       (chest_ctx_gen),
      .chest_ctx_pattern   (chest_ctx_pattern),
      .chest_ctx_group     (chest_ctx_group),
      .chest_ctx_rb_start  (chest_ctx_rb_start),
      .chest_ctx_rb_num    (chest_ctx_rb_num),
      .chest_ctx_layers    (chest_ctx_layers),
      .chest_ctx_doppler   (chest_ctx_doppler),
      .chest_ctx_class     (chest_ctx_class),
      .chest_ctx_est_mask  (chest_ctx_est_mask),
      .chest_ctx_job_mask  (chest_ctx_job_mask),
      .chest_ctx_last      (chest_ctx_last),
      .chest_ctx_ssb       (chest_ctx_ssb),
      .chest_ctx_sc_offset (chest_ctx_sc_offset),
      .chest_ready_set     (chest_ready_set),
      .chest_ready_ctx     (chest_ready_ctx),
      .chest_ready_gen     (chest_ready_gen),
      .chest_ready_mask    (chest_ready_mask),
      .chest_est_ready     (chest_est_ready),
      .chest_ctx_exp       (chest_ctx_exp),
      .chest_ctl_idle      (chest_ctl_idle)
  );

  snp_chest_meas u_meas (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .test_en               (test_en),
      .seq_srst              (seq_srst),
      .chest_cmd_valid       (chest_cmd_valid),
      .chest_cmd_sym         (chest_cmd_sym),
      .chest_cmd_second      (chest_cmd_second),
      .chest_cmd_final       (chest_cmd_final),
      .chest_cmd_first       (chest_cmd_first),
      .chest_cmd_page        (chest_cmd_page),
      .chest_cmd_bank        (chest_cmd_bank),
      .chest_cmd_adv         (chest_cmd_adv),
      .chest_cmd_exp         (chest_cmd_exp),
      .chest_cmd_desc        (chest_cmd_desc),
      .chest_meas_busy       (chest_meas_busy),
      .chest_meas_exp_valid  (chest_meas_exp_valid),
      .chest_meas_exp        (chest_meas_exp),
      .chest_meas_done       (chest_meas_done),
      .chest_meas_noise      (chest_meas_noise),
      .chest_meas_noise_valid(chest_meas_noise_valid),
      .chest_meas_ref_exp    (chest_meas_ref_exp),
      .ls_valid_s1           (chest_ls_valid_s1),
      .ls_values_s1          (chest_ls_values_s1),
      .chest_rs_start        (chest_rs_start),
      .chest_rs_desc         (chest_rs_desc),
      .chest_rs_sym          (chest_rs_sym),
      .chest_rs_second       (chest_rs_second),
      .rs_dmrs_valid         (rs_dmrs_valid),
      .chest_rs_ready        (chest_rs_ready),
      .rs_dmrs_sc            (rs_dmrs_sc),
      .rs_dmrs_ref           (rs_dmrs_ref),
      .rs_dmrs_kprime        (rs_dmrs_kprime),
      .rs_dmrs_last          (rs_dmrs_last),
      .chest_grid_req        (chest_grid_req),
      .chest_grid_bank       (chest_grid_bank),
      .chest_grid_sym        (chest_grid_sym),
      .chest_grid_sc         (chest_grid_sc),
      .grid_chest_gnt        (grid_chest_gnt),
      .grid_chest_rvalid     (grid_chest_rvalid),
      .grid_chest_rdata      (grid_chest_rdata),
      .grid_chest_rexp0      (grid_chest_rexp0),
      .grid_chest_rexp1      (grid_chest_rexp1),
      .chest_ls_wr_en        (chest_ls_wr_en),
      .chest_ls_wr_addr      (chest_ls_wr_addr),
      .chest_ls_wr_data      (chest_ls_wr_data),
      .chest_ls_rd_en        (chest_meas_ls_rd_en),
      .chest_ls_rd_addr      (chest_meas_ls_rd_addr),
      .chest_ls_rd_data      (chest_ls_rd_data)
  );

  // Tracking takes no PBCH symbol, so an SSB command reaches it as a PDCCH one
  wire cmd_ssb = chest_cmd_desc[SNP_D0_TYPE_LSB+:SNP_D0_TYPE_W] == SNP_JOB_SSB;
  wire [191:0] chest_trk_desc = {
    chest_cmd_desc[191:SNP_D0_TYPE_W], cmd_ssb ? SNP_JOB_PDCCH : chest_cmd_desc[SNP_D0_TYPE_W-1:0]
  };

  snp_chest_trk u_trk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .test_en               (test_en),
      .seq_srst              (seq_srst),
      .chest_ram_sleep       (chest_ram_sleep),
      .chest_cmd_valid       (chest_cmd_valid),
      .chest_cmd_sym         (chest_cmd_sym),
      .chest_cmd_second      (chest_cmd_second),
      .chest_cmd_first       (chest_cmd_first),
      .chest_cmd_bank        (chest_cmd_bank),
      .chest_cmd_desc        (chest_trk_desc),
      .ls_valid_s1           (chest_ls_valid_s1),
      .ls_values_s1          (chest_ls_values_s1),
      .chest_meas_ref_exp    (chest_meas_ref_exp),
      .chest_meas_noise_valid(chest_meas_noise_valid),
      .chest_meas_done       (chest_meas_done),
      .chest_meas_noise      (chest_meas_noise),
      .chest_trk_valid       (chest_trk_valid),
      .chest_trk_bank        (chest_trk_bank),
      .chest_trk_sym         (chest_trk_sym),
      .chest_trk_exp         (chest_trk_exp),
      .chest_trk_freq_re     (chest_trk_freq_re),
      .chest_trk_freq_im     (chest_trk_freq_im),
      .chest_trk_freq_delta  (chest_trk_freq_delta),
      .chest_trk_time_re     (chest_trk_time_re),
      .chest_trk_time_im     (chest_trk_time_im),
      .chest_trk_time_valid  (chest_trk_time_valid),
      .chest_trk_time_dist   (chest_trk_time_dist),
      .chest_trk_noise       (chest_trk_noise),
      .chest_trk_snr_class   (chest_trk_snr_class),
      .chest_trk_busy        (chest_trk_busy)
  );

  snp_chest_ifft u_ifft (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .seq_srst           (seq_srst),
      .seq_ram_sleep_chest(seq_ram_sleep_chest),
      .chest_cmd_valid    (chest_cmd_valid),
      .chest_cmd_first    (chest_cmd_first),
      .chest_cmd_final    (chest_cmd_final),
      .chest_cmd_desc     (chest_cmd_desc),
      .chest_meas_done    (chest_meas_done),
      .chest_ls_wr_en     (chest_ls_wr_en),
      .chest_ls_wr_data   (chest_ls_wr_data[63:0]),
      .chest_ifft_valid   (chest_ifft_valid),
      .fft_ifft_ready     (fft_ifft_ready),
      .chest_ifft_data    (chest_ifft_data),
      .chest_ifft_last    (chest_ifft_last),
      .chest_ifft_busy    (chest_ifft_busy)
  );

  // Put the RAMs to sleep
  // A job can close while one of its DMRS symbols is measured or its estimate is
  // filtered. That work runs to its end, so the RAMs sleep only once no context is
  // open and every stage that reaches them is idle.
  wire chest_ram_quiet = !chest_cmd_valid && !chest_meas_busy && !chest_trk_busy &&
      chest_filt_idle && chest_buf_idle;
  assign chest_ram_sleep = chest_ctx_active == 6'd0 && chest_ram_quiet || seq_ram_sleep_chest;

  // LS buffer, the measurement read first
  snp_ram_2p #(
      .DEPTH     (LS_DEPTH),
      .WIDTH     (LS_WORD_W),
      .ADDR_WIDTH(LS_ADDR_W)
  ) u_ls_ram (
      .clk    (clk),
      .test_en(test_en),
      .sleep  (chest_ram_sleep),
      .wr_en  (chest_ls_wr_en),
      .wr_addr(chest_ls_wr_addr),
      .wr_mask({LS_WORD_W{1'b1}}),
      .wr_data(chest_ls_wr_data),
      .rd_en  (chest_meas_ls_rd_en || chest_filt_ls_rd_en),
      .rd_addr(chest_meas_ls_rd_en ? chest_meas_ls_rd_addr : chest_filt_ls_rd_addr),
      .rd_data(chest_ls_rd_data)
  );

  snp_chest_filt u_filt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .test_en              (test_en),
      .seq_srst             (seq_srst),
      .chest_page_ready     (chest_page_ready),
      .chest_page_index     (chest_page_index),
      .chest_page_ctx       (chest_page_ctx),
      .chest_page_gen       (chest_page_gen),
      .chest_page_sym       (chest_page_sym),
      .chest_page_count     (chest_page_count),
      .chest_page_adv       (chest_page_adv),
      .chest_page_noise     (chest_page_noise),
      .chest_page_pop       (chest_page_pop),
      .chest_ctx_active     (chest_ctx_active),
      .chest_ctx_gen        (chest_ctx_gen),
      .chest_ctx_pattern    (chest_ctx_pattern),
      .chest_ctx_group      (chest_ctx_group),
      .chest_ctx_rb_start   (chest_ctx_rb_start),
      .chest_ctx_rb_num     (chest_ctx_rb_num),
      .chest_ctx_layers     (chest_ctx_layers),
      .chest_ctx_doppler    (chest_ctx_doppler),
      .chest_ctx_class      (chest_ctx_class),
      .chest_ctx_est_mask   (chest_ctx_est_mask),
      .chest_ctx_job_mask   (chest_ctx_job_mask),
      .chest_ctx_last       (chest_ctx_last),
      .chest_ctx_ssb        (chest_ctx_ssb),
      .chest_ctx_sc_offset  (chest_ctx_sc_offset),
      .cfg_pbch_offset      (cfg_cell_id[1:0]),
      .chest_filt_ls_rd_en  (chest_filt_ls_rd_en),
      .chest_filt_ls_rd_addr(chest_filt_ls_rd_addr),
      .chest_meas_ls_rd_en  (chest_meas_ls_rd_en),
      .chest_ls_rd_data     (chest_ls_rd_data),
      .chest_buf_free       (chest_buf_free),
      .chest_buf_noise      (chest_buf_noise),
      .chest_avg_rd_en      (chest_avg_rd_en),
      .chest_avg_rd_buf     (chest_avg_rd_buf),
      .chest_avg_rd_addr    (chest_avg_rd_addr),
      .chest_avg_gnt        (chest_avg_gnt),
      .chest_avg_rd_data    (chest_avg_rd_data),
      .chest_est_wr_en      (chest_est_wr_en),
      .chest_est_wr_buf     (chest_est_wr_buf),
      .chest_est_wr_addr    (chest_est_wr_addr),
      .chest_est_wr_mask    (chest_est_wr_mask),
      .chest_est_wr_data    (chest_est_wr_data),
      .chest_est_alloc      (chest_est_alloc),
      .chest_est_alloc_buf  (chest_est_alloc_buf),
      .chest_est_open       (chest_est_open),
      .chest_est_done       (chest_est_done),
      .chest_est_discard    (chest_est_discard),
      .chest_est_ctx        (chest_est_ctx),
      .chest_est_sym        (chest_est_sym),
      .chest_est_first      (chest_est_first),
      .chest_est_prev       (chest_est_prev),
      .chest_est_last_user  (chest_est_last_user),
      .chest_new_noise      (chest_est_noise_new),
      .chest_est_base       (chest_est_base),
      .chest_est_hold       (chest_est_hold),
      .chest_est_release    (chest_est_release),
      .chest_ready_set      (chest_ready_set),
      .chest_ready_ctx      (chest_ready_ctx),
      .chest_ready_gen      (chest_ready_gen),
      .chest_ready_mask     (chest_ready_mask),
      .chest_est_early      (chest_est_early),
      .chest_est_fill       (chest_est_fill),
      .chest_filt_idle      (chest_filt_idle)
  );

  snp_chest_buf u_buf (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (test_en),
      .seq_srst           (seq_srst),
      .eq_est_req         (eq_est_req),
      .eq_est_ctx         (eq_est_ctx),
      .eq_est_sym         (eq_est_sym),
      .eq_est_sc          (eq_est_sc),
      .chest_est_rvalid   (chest_est_rvalid),
      .chest_est_rdata    (chest_est_rdata),
      .chest_est_noise    (chest_est_noise),
      .eq_sym_done        (eq_sym_done),
      .eq_sym_done_ctx    (eq_sym_done_ctx),
      .eq_sym_done_sym    (eq_sym_done_sym),
      .eq_job_done        (eq_job_done),
      .eq_job_done_ctx    (eq_job_done_ctx),
      .chest_ctx_active   (chest_ctx_active),
      .chest_ctx_doppler  (chest_ctx_doppler),
      .chest_ctx_layers   (chest_ctx_layers),
      .chest_ram_sleep    (chest_ram_sleep),
      .chest_buf_free     (chest_buf_free),
      .chest_buf_noise    (chest_buf_noise),
      .chest_est_alloc    (chest_est_alloc),
      .chest_est_alloc_buf(chest_est_alloc_buf),
      .chest_avg_rd_en    (chest_avg_rd_en),
      .chest_avg_rd_buf   (chest_avg_rd_buf),
      .chest_avg_rd_addr  (chest_avg_rd_addr),
      .chest_avg_gnt      (chest_avg_gnt),
      .chest_avg_rd_data  (chest_avg_rd_data),
      .chest_est_wr_en    (chest_est_wr_en),
      .chest_est_wr_buf   (chest_est_wr_buf),
      .chest_est_wr_addr  (chest_est_wr_addr),
      .chest_est_wr_mask  (chest_est_wr_mask),
      .chest_est_wr_data  (chest_est_wr_data),
      .chest_est_open     (chest_est_open),
      .chest_est_done     (chest_est_done),
      .chest_est_discard  (chest_est_discard),
      .chest_est_ctx      (chest_est_ctx),
      .chest_est_sym      (chest_est_sym),
      .chest_est_first    (chest_est_first),
      .chest_est_prev     (chest_est_prev),
      .chest_est_last_user(chest_est_last_user),
      .chest_new_noise    (chest_est_noise_new),
      .chest_est_base     (chest_est_base),
      .chest_est_hold     (chest_est_hold),
      .chest_est_release  (chest_est_release),
      .chest_buf_idle     (chest_buf_idle)
  );

  assign chest_idle = chest_ctl_idle && !chest_meas_busy && chest_filt_idle && chest_buf_idle &&
      !chest_trk_busy && !chest_ifft_busy;

endmodule
