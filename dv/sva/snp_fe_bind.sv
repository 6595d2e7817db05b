// Front-end checker bind

bind snp_fe snp_fe_sva u_snp_fe_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_srst          (seq_srst),
    .seq_smp_valid     (seq_smp_valid),
    .fe_issue_s1       (fe_issue_s1),
    .fe_buf_we         (fe_buf_we),
    .fe_buf_wdata      (fe_buf_wdata),
    .fe_pss_valid      (fe_pss_valid),
    .fe_sym_valid      (fe_sym_valid),
    .fe_sym_shift0     (fe_sym_shift0),
    .fe_sym_shift1     (fe_sym_shift1),
    .fe_gain           (fe_gain),
    .fe_idle           (fe_idle),
    .cfg_nco_inc       (cfg_nco_inc),
    .seq_smp_skip_phase(seq_smp_skip_phase),
    .fe_phase          (fe_phase)
);
