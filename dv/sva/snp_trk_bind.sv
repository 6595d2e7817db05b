// Tracking checker bind

bind snp_trk snp_trk_sva u_snp_trk_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_srst       (seq_srst),
    .fft_cp_valid   (fft_cp_valid),
    .fft_out_valid  (fft_out_valid),
    .fft_out_inverse(fft_out_inverse),
    .chest_trk_valid(chest_trk_valid),
    .cfg_trk_clear  (cfg_trk_clear),
    .trk_meas_valid (trk_meas_valid),
    .trk_meas_slot  (trk_meas_slot),
    .trk_meas_freq  (trk_meas_freq),
    .trk_meas_sco   (trk_meas_sco),
    .trk_meas_timing(trk_meas_timing),
    .trk_freq       (trk_freq),
    .trk_sco        (trk_sco),
    .trk_timing_step(trk_timing_step),
    .trk_ds_class   (trk_ds_class),
    .trk_rec_valid  (trk_rec_valid),
    .trk_rec_data   (trk_rec_data),
    .trk_idle       (trk_idle),
    .profile_reading(u_profile.pass_read),
    .close_due      (close_due && set_open[trk_slot_prev[0]]),
    .close_busy     (close_busy)
);
