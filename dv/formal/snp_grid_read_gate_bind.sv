// Grid read gate checker bind

// Bound in the unit so that the checker runs on the clock ahead of the read gate
bind snp_grid snp_grid_read_gate_sva u_snp_grid_read_gate_sva (
    .clk(clk),
    .rst_n(rst_n),
    .grid_read_req({u_read.eq_grid_req, u_read.sss_grid_req, u_read.chest_grid_req}),
    .grid_read_valid({
      u_read.grid_valid_r2[2],
      u_read.grid_valid_r2[1],
      u_read.grid_valid_r2[0],
      u_read.grid_valid_r1[2],
      u_read.grid_valid_r1[1],
      u_read.grid_valid_r1[0],
      u_read.grid_eq_rvalid,
      u_read.grid_sss_rvalid,
      u_read.grid_chest_rvalid
    }),
    .grid_read_load(u_read.grid_read_load),
    .grid_request_load({u_read.grid_gnt[2], u_read.grid_gnt[1], u_read.grid_gnt[0]}),
    .grid_request_state({
      u_read.g_request[2].grid_target_q,
      u_read.g_request[2].grid_row_q,
      u_read.g_request[2].grid_exp_q,
      u_read.g_request[2].grid_flag_q,
      u_read.g_request[1].grid_target_q,
      u_read.g_request[1].grid_row_q,
      u_read.g_request[1].grid_exp_q,
      u_read.g_request[1].grid_flag_q,
      u_read.g_request[0].grid_target_q,
      u_read.g_request[0].grid_row_q,
      u_read.g_request[0].grid_exp_q,
      u_read.g_request[0].grid_flag_q
    }),
    .grid_delay_load({u_read.grid_valid_r1[2], u_read.grid_valid_r1[1], u_read.grid_valid_r1[0]}),
    .grid_delay_state({
      u_read.g_delay[2].grid_target_q,
      u_read.g_delay[2].grid_exp_q,
      u_read.g_delay[2].grid_flag_q,
      u_read.g_delay[1].grid_target_q,
      u_read.g_delay[1].grid_exp_q,
      u_read.g_delay[1].grid_flag_q,
      u_read.g_delay[0].grid_target_q,
      u_read.g_delay[0].grid_exp_q,
      u_read.g_delay[0].grid_flag_q
    }),
    .grid_return_load({u_read.grid_valid_r2[2], u_read.grid_valid_r2[1], u_read.grid_valid_r2[0]}),
    .grid_return_state({
      u_read.grid_eq_rdata,
      u_read.grid_eq_rexp0,
      u_read.grid_eq_rexp1,
      u_read.grid_eq_rflag,
      u_read.grid_sss_rdata,
      u_read.grid_sss_rexp0,
      u_read.grid_sss_rexp1,
      u_read.grid_sss_rflag,
      u_read.grid_chest_rdata,
      u_read.grid_chest_rexp0,
      u_read.grid_chest_rexp1,
      u_read.grid_chest_rflag
    })
);
