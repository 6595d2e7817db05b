// Checker bind for snp_chest

bind snp_chest snp_chest_sva u_snp_chest_sva (
    .clk(clk),
    .rst_n(rst_n),
    .seq_srst(seq_srst),
    .eq_est_req(eq_est_req),
    .chest_est_rvalid(chest_est_rvalid),
    .chest_grid_req(chest_grid_req),
    .grid_chest_gnt(grid_chest_gnt),
    .grid_chest_rvalid(grid_chest_rvalid),
    .rs_dmrs_valid(rs_dmrs_valid),
    .chest_rs_ready(chest_rs_ready),
    .chest_est_wr_en(chest_est_wr_en),
    .chest_est_wr_buf(chest_est_wr_buf),
    .chest_buf_valid(u_buf.buf_valid),
    .chest_page_used(u_ctl.page_used),
    .chest_meas_read(u_meas.read_valid_s3),
    .grid_written(grid_written),
    .chest_grid_bank(chest_grid_bank),
    .chest_grid_sym(chest_grid_sym),
    .chest_ifft_valid(chest_ifft_valid),
    .fft_ifft_ready(fft_ifft_ready),
    .chest_ifft_data(chest_ifft_data),
    .chest_ifft_last(chest_ifft_last),
    .chest_ifft_push(u_ifft.read_pending),
    .chest_ifft_full(u_ifft.fifo_full),
    .chest_meas_done(chest_meas_done),
    .chest_trk_sums_busy(u_trk.take_s2 || u_trk.take_s3 || u_trk.take_s4 || u_trk.take_s5 ||
                         u_trk.take_s6),
    .chest_trk_class_step(u_trk.class_step)
);
