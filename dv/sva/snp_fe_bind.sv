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
    .seq_gain_hold     (seq_gain_hold),
    .fe_phase          (fe_phase),
    .fe_reset_open     (fe_reset_open),
    .fe_control_load   (fe_control_load),
    .fe_decide_change  (fe_decide_change),
    .fe_nco_index_s2   (fe_nco_index_s2),
    .fe_cos            (fe_cos),
    .fe_sin            (fe_sin),
    .fe_rot_mul_load   (u_path.fe_rot_mul_load)
);

bind snp_fe_dc snp_fe_reset_copy_sva u_snp_fe_reset_copy_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .part_open (fe_dc_open),
    .part_rst_n(fe_dc_rst_n)
);

bind snp_fe_iq snp_fe_reset_copy_sva u_snp_fe_reset_copy_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .part_open (fe_iq_open),
    .part_rst_n(fe_iq_rst_n)
);

bind snp_fe_sym snp_fe_reset_copy_sva u_snp_fe_reset_copy_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .part_open (fe_sym_open),
    .part_rst_n(fe_sym_rst_n)
);
