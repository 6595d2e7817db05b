// Formal checker binds for the output stage

bind snp_eq_out snp_eq_out_sva u_snp_eq_out_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .seq_srst   (seq_srst),
    .eq_closing (eq_closing),
    .axis_tvalid(axis_tvalid),
    .axis_tready(axis_tready),
    .axis_tdata (axis_tdata),
    .axis_tkeep (axis_tkeep),
    .axis_tid   (axis_tid),
    .axis_tuser (axis_tuser),
    .axis_tlast (axis_tlast)
);
