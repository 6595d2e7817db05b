// SSS checker bind

bind snp_sss snp_sss_sva u_snp_sss_sva (
    .clk(clk),
    .rst_n(rst_n),
    .seq_srst(seq_srst),
    .seq_search_run(seq_search_run),
    .seq_sss_start(seq_sss_start),
    .seq_sss_cand(seq_sss_cand),
    .grid_written(grid_written),
    .sss_grid_req(sss_grid_req),
    .sss_grid_search(sss_grid_search),
    .sss_grid_bank(sss_grid_bank),
    .sss_grid_sym(sss_grid_sym),
    .sss_grid_sc(sss_grid_sc),
    .grid_sss_gnt(grid_sss_gnt),
    .sss_cand_done(sss_cand_done),
    .sss_cand_done_cand(sss_cand_done_cand),
    .sss_meas_valid(sss_meas_valid),
    .sss_meas_data(sss_meas_data),
    .sss_job_done(sss_job_done),
    .sss_idle(sss_idle),
    .sss_store_en(u_corr.u_store.en || u_pbch.u_store.en),
    .seq_job_valid(seq_job_valid),
    .seq_job_type(seq_job_desc[1:0]),
    .sss_ssb_count(u_ctl.sss_ssb_count),
    .sss_ssb_pop(u_ctl.sss_ssb_pop),
    .corr_start(u_corr.sss_corr_start && u_corr.sss_corr_state == 2'd0),
    .corr_search(u_corr.sss_corr_search),
    .corr_fresh(u_corr.sss_corr_fresh),
    .corr_cand(u_corr.sss_corr_cand),
    .corr_bursts({
      u_pbch.sss_bursts[3], u_pbch.sss_bursts[2], u_pbch.sss_bursts[1], u_pbch.sss_bursts[0]
    }),
    .pbch_valid(u_pbch.sss_entry_valid),
    .pbch_hyp(u_pbch.sss_entry_hyp),
    .pbch_store_en(u_pbch.u_store.en),
    .pbch_search(u_pbch.sss_search_q)
);
