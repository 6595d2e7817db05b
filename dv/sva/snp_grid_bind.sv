// Grid checker bind

bind snp_grid snp_grid_sva u_snp_grid_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_srst         (seq_srst),
    .fft_out_valid    (fft_out_valid),
    .fft_out_ant      (fft_out_ant),
    .fft_out_bin      (fft_out_bin),
    .fft_out_inverse  (fft_out_inverse),
    .chest_grid_req   (chest_grid_req),
    .chest_grid_bank  (chest_grid_bank),
    .chest_grid_sym   (chest_grid_sym),
    .sss_grid_req     (sss_grid_req),
    .sss_grid_bank    (sss_grid_bank),
    .sss_grid_sym     (sss_grid_sym),
    .eq_grid_req      (eq_grid_req),
    .eq_grid_bank     (eq_grid_bank),
    .eq_grid_sym      (eq_grid_sym),
    .grid_chest_gnt   (grid_chest_gnt),
    .grid_sss_gnt     (grid_sss_gnt),
    .grid_eq_gnt      (grid_eq_gnt),
    .grid_chest_rvalid(grid_chest_rvalid),
    .grid_sss_rvalid  (grid_sss_rvalid),
    .grid_eq_rvalid   (grid_eq_rvalid),
    .grid_written     (grid_written),
    .grid_idle        (grid_idle)
);
