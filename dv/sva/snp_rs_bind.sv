// Reference-signal checker bind

bind snp_rs snp_rs_sva u_snp_rs_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_srst       (seq_srst),
    .chest_rs_start (chest_rs_start),
    .chest_rs_desc  (chest_rs_desc),
    .chest_rs_sym   (chest_rs_sym),
    .chest_rs_second(chest_rs_second),
    .rs_dmrs_valid  (rs_dmrs_valid),
    .chest_rs_ready (chest_rs_ready),
    .rs_dmrs_sc     (rs_dmrs_sc),
    .rs_dmrs_ref    (rs_dmrs_ref),
    .rs_dmrs_kprime (rs_dmrs_kprime),
    .rs_dmrs_last   (rs_dmrs_last),
    .eq_rs_start    (eq_rs_start),
    .rs_data_valid  (rs_data_valid),
    .eq_rs_ready    (eq_rs_ready),
    .rs_data_sc     (rs_data_sc),
    .rs_data_last   (rs_data_last),
    .rs_data_empty  (rs_data_empty),
    .rs_idle        (rs_idle)
);
