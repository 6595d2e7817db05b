// Protocol checkers on the top-level ports

bind snp_top snp_apb_sva #(
    .ADDR_W  (12),
    .DATA_W  (32),
    .ONE_WAIT(1)
) u_apb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (apb_psel),
    .penable(apb_penable),
    .pwrite (apb_pwrite),
    .paddr  (apb_paddr),
    .pwdata (apb_pwdata),
    .pstrb  (apb_pstrb),
    .pprot  (apb_pprot),
    .prdata (apb_prdata),
    .pready (apb_pready),
    .pslverr(apb_pslverr)
);

bind snp_top snp_axis_sva u_axis_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(axis_tvalid),
    .tready(axis_tready),
    .tdata (axis_tdata),
    .tkeep (axis_tkeep),
    .tid   (axis_tid),
    .tuser (axis_tuser),
    .tlast (axis_tlast)
);
