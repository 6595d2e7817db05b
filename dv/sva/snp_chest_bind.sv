// Checker bind for snp_chest

bind snp_chest snp_chest_sva u_snp_chest_sva (
    .clk(clk),
    .rst_n(rst_n),
    .seq_srst(seq_srst),
    .eq_est_req(eq_est_req),
    .eq_est_ctx(eq_est_ctx),
    .eq_est_sym(eq_est_sym),
    .eq_est_sc(eq_est_sc),
    .chest_est_ready(chest_est_ready),
    .chest_est_early(chest_est_early),
    .chest_est_fill(chest_est_fill),
    .chest_est_wr_addr(chest_est_wr_addr),
    .chest_est_rvalid(chest_est_rvalid),
    .chest_grid_req(chest_grid_req),
    .grid_chest_gnt(grid_chest_gnt),
    .grid_chest_rvalid(grid_chest_rvalid),
    .rs_dmrs_valid(rs_dmrs_valid),
    .chest_rs_ready(chest_rs_ready),
    .chest_est_wr_en(chest_est_wr_en),
    .chest_est_wr_buf(chest_est_wr_buf),
    .chest_buf_valid({u_buf.pbch_valid, u_buf.buf_valid}),
    .chest_page_valid(u_ctl.page_valid),
    .chest_page_done(u_ctl.page_done),
    .chest_page_push(u_ctl.page_push),
    .chest_page_write(u_ctl.page_write),
    .chest_meas_page(u_ctl.meas_page),
    .chest_meas_active(chest_cmd_valid || chest_meas_busy),
    .chest_head_hot(u_ctl.head_hot),
    .chest_page_pop(chest_page_pop),
    .chest_filt_start(u_filt.start),
    .chest_filt_drop(u_filt.drop),
    .chest_filt_waiting(u_filt.filt_state == 3'd0 && !chest_page_pop),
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
    .chest_trk_class_step(u_trk.class_step),
    .chest_scale_upper(u_meas.u_rotate.scale_upper_s9),
    .chest_scale_next(u_meas.u_rotate.scale_valid_s8),
    .chest_square_upper(u_meas.u_noise.upper_pending),
    .chest_square_next(u_meas.u_noise.residual_valid_s10),
    .chest_idle(chest_idle),
    .chest_in_flight(chest_cmd_valid || chest_meas_busy || u_filt.filt_state != 3'd0 ||
                     u_filt.out_valid_s1 || u_filt.u_taps.valid_pipe[2] ||
                     u_filt.u_taps.valid_pipe[3] || u_filt.u_taps.valid_pipe[4] ||
                     u_filt.u_taps.valid_pipe[5] || u_filt.u_taps.valid_pipe[6] ||
                     u_filt.u_taps.valid_pipe[7] || u_filt.u_taps.valid_pipe[8] ||
                     u_filt.u_taps.valid_pipe[9] || u_filt.u_taps.valid_pipe[10] ||
                     u_filt.u_taps.valid_pipe[11] || chest_est_wr_en ||
                     u_buf.read_valid_s1 || u_buf.read_valid_s2 || u_buf.read_valid_s3 ||
                     u_buf.rvalid_s4 || u_buf.rvalid_s5 || u_trk.take_s2 || u_trk.take_s3 ||
                     u_trk.take_s4 || u_trk.take_s5 || u_trk.take_s6 || chest_trk_valid ||
                     chest_ifft_valid || u_ifft.read_pending),
    .chest_best_index({u_ctl.best_sym, u_ctl.best_ctx}),
    .chest_best_hot({u_ctl.best_sym_hot, u_ctl.best_ctx_hot}),
    .chest_head_ready(u_ctl.head_ready),
    .chest_head_fields({
      u_ctl.head_index,
      u_ctl.head_ctx,
      u_ctl.head_gen,
      u_ctl.head_sym,
      u_ctl.head_count,
      u_ctl.head_adv,
      u_ctl.head_noise
    }),
    .chest_page_fields({
      u_ctl.head_index,
      u_ctl.page_ctx[u_ctl.head_index],
      u_ctl.page_gen[u_ctl.head_index],
      u_ctl.page_sym[u_ctl.head_index],
      u_ctl.page_count[u_ctl.head_index],
      u_ctl.page_adv[u_ctl.head_index],
      u_ctl.page_noise[u_ctl.head_index]
    }),
    .chest_class_step(u_trk.class_step),
    .chest_meas_noise(chest_meas_noise),
    .chest_power_count(u_trk.power_count),
    .chest_noise_total(u_trk.noise_total)
);
