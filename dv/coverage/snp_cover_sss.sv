// SSS cover points

module snp_cover_sss (
    input logic clk,
    input logic rst_n,
    input logic sss_stale_start
);

  c_sss_stale_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) sss_stale_start);

endmodule

// Bound to the control block, so the unit testbench reaches the point as well
bind snp_sss_ctl snp_cover_sss u_snp_cover_sss (
    .clk            (clk),
    .rst_n          (rst_n),
    .sss_stale_start(sss_item_start && sss_item_search && sss_item_fresh &&
                     sss_served[sss_item_cand])
);
