// Tracking checker bind

bind snp_trk snp_trk_sva u_snp_trk_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_srst        (seq_srst),
    .fft_cp_valid    (fft_cp_valid),
    .fft_out_valid   (fft_out_valid),
    .fft_out_inverse (fft_out_inverse),
    .chest_trk_valid (chest_trk_valid),
    .cfg_trk_clear   (cfg_trk_clear),
    .trk_meas_valid  (trk_meas_valid),
    .trk_meas_slot   (trk_meas_slot),
    .trk_meas_freq   (trk_meas_freq),
    .trk_meas_sco    (trk_meas_sco),
    .trk_meas_timing (trk_meas_timing),
    .trk_freq        (trk_freq),
    .trk_sco         (trk_sco),
    .trk_timing_step (trk_timing_step),
    .trk_ds_class    (trk_ds_class),
    .trk_rec_valid   (trk_rec_valid),
    .trk_rec_data    (trk_rec_data),
    .trk_idle        (trk_idle),
    .profile_reading (u_profile.pass_read),
    .close_due       (close_due && set_open[trk_slot_prev[0]]),
    .close_busy      (close_busy),
    .profile_done    (u_profile.result_valid),
    .profile_present (u_profile.result_present),
    .profile_first   (u_profile.result_first),
    .profile_comb6   (u_profile.pass_lo != 8'd64),
    .seq_smp_boundary(seq_smp_boundary),
    .seq_slot_count  (seq_slot_count),
    .slot_known      (trk_slot_known),
    .slot            (trk_slot)
);

bind snp_trk snp_trk_activity u_snp_trk_activity (
    .clk(clk),
    .close_clk(u_close.trk_close_clk),
    .cp_clk(trk_cp_clk),
    .chest_clk(trk_chest_clk),
    .set_clk({
      g_set[1].trk_prof_clk,
      g_set[1].trk_phase_clk,
      g_set[1].trk_slope_first_clk,
      g_set[1].trk_sum_slope_clk,
      g_set[1].trk_sum_cp_clk,
      g_set[1].trk_head_clk,
      g_set[0].trk_prof_clk,
      g_set[0].trk_phase_clk,
      g_set[0].trk_slope_first_clk,
      g_set[0].trk_sum_slope_clk,
      g_set[0].trk_sum_cp_clk,
      g_set[0].trk_head_clk
    }),
    .seq_count(seq_count)
);
