// DRX checker bind

bind snp_seq_drx snp_seq_drx_sva u_snp_seq_drx_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_gating        (cfg_gating),
    .cfg_drx_enable    (cfg_drx_enable),
    .csr_push_req      (csr_push_req),
    .seq_srst_busy     (seq_srst_busy),
    .seq_units_idle    (seq_units_idle),
    .seq_job_units_idle(seq_job_units_idle),
    .seq_core_idle     (seq_core_idle),
    .seq_smp_valid     (seq_smp_valid),
    .drx_state         (drx_state),
    .seq_asleep        (seq_asleep),
    .seq_drx_drain     (seq_drx_drain),
    .seq_drx_hold_fe   (seq_drx_hold_fe),
    .seq_drx_hold_pss  (seq_drx_hold_pss),
    .seq_drx_hold_trk  (seq_drx_hold_trk),
    .seq_drx_open_fft  (seq_drx_open_fft),
    .seq_drx_slept     (seq_drx_slept)
);
