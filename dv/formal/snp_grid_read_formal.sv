// Grid read formal harness

module snp_grid_read_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_srst,
    input logic         chest_grid_req,
    input logic         chest_grid_bank,
    input logic [  3:0] chest_grid_sym,
    input logic [  8:0] chest_grid_sc,
    input logic         sss_grid_req,
    input logic         sss_grid_bank,
    input logic [  3:0] sss_grid_sym,
    input logic [  8:0] sss_grid_sc,
    input logic         sss_grid_search,
    input logic         eq_grid_req,
    input logic         eq_grid_bank,
    input logic [  3:0] eq_grid_sym,
    input logic [  8:0] eq_grid_sc,
    input logic         grid_wnext_valid,
    input logic         grid_wnext_bank,
    input logic [  2:0] grid_wnext_macro,
    input logic [335:0] grid_exp_flat,
    input logic [ 27:0] grid_overrun_flags,
    input logic [191:0] grid_search_exp_flat,
    input logic [ 31:0] grid_search_overrun,
    input logic [639:0] grid_ram_rdata
);

  logic started = 1'b0;
  logic grid_chest_gnt;
  logic grid_sss_gnt;
  logic grid_eq_gnt;
  logic [9:0] grid_rd_en;
  logic [99:0] grid_rd_addr;
  logic grid_chest_rvalid;
  logic [63:0] grid_chest_rdata;
  logic [5:0] grid_chest_rexp0;
  logic [5:0] grid_chest_rexp1;
  logic grid_chest_rflag;
  logic grid_sss_rvalid;
  logic [63:0] grid_sss_rdata;
  logic [5:0] grid_sss_rexp0;
  logic [5:0] grid_sss_rexp1;
  logic grid_sss_rflag;
  logic grid_eq_rvalid;
  logic [63:0] grid_eq_rdata;
  logic [5:0] grid_eq_rexp0;
  logic [5:0] grid_eq_rexp1;
  logic grid_eq_rflag;
  logic grid_read_busy;
  logic grid_read_load;

  // Start in reset
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  snp_grid_read u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .test_en             (1'b0),
      .seq_srst            (seq_srst),
      .chest_grid_req      (chest_grid_req),
      .chest_grid_bank     (chest_grid_bank),
      .chest_grid_sym      (chest_grid_sym),
      .chest_grid_sc       (chest_grid_sc),
      .sss_grid_req        (sss_grid_req),
      .sss_grid_bank       (sss_grid_bank),
      .sss_grid_sym        (sss_grid_sym),
      .sss_grid_sc         (sss_grid_sc),
      .sss_grid_search     (sss_grid_search),
      .eq_grid_req         (eq_grid_req),
      .eq_grid_bank        (eq_grid_bank),
      .eq_grid_sym         (eq_grid_sym),
      .eq_grid_sc          (eq_grid_sc),
      .grid_wnext_valid    (grid_wnext_valid),
      .grid_wnext_bank     (grid_wnext_bank),
      .grid_wnext_macro    (grid_wnext_macro),
      .grid_exp_flat       (grid_exp_flat),
      .grid_overrun_flags  (grid_overrun_flags),
      .grid_search_exp_flat(grid_search_exp_flat),
      .grid_search_overrun (grid_search_overrun),
      .grid_ram_rdata      (grid_ram_rdata),
      .grid_chest_gnt      (grid_chest_gnt),
      .grid_sss_gnt        (grid_sss_gnt),
      .grid_eq_gnt         (grid_eq_gnt),
      .grid_rd_en          (grid_rd_en),
      .grid_rd_addr        (grid_rd_addr),
      .grid_chest_rvalid   (grid_chest_rvalid),
      .grid_chest_rdata    (grid_chest_rdata),
      .grid_chest_rexp0    (grid_chest_rexp0),
      .grid_chest_rexp1    (grid_chest_rexp1),
      .grid_chest_rflag    (grid_chest_rflag),
      .grid_sss_rvalid     (grid_sss_rvalid),
      .grid_sss_rdata      (grid_sss_rdata),
      .grid_sss_rexp0      (grid_sss_rexp0),
      .grid_sss_rexp1      (grid_sss_rexp1),
      .grid_sss_rflag      (grid_sss_rflag),
      .grid_eq_rvalid      (grid_eq_rvalid),
      .grid_eq_rdata       (grid_eq_rdata),
      .grid_eq_rexp0       (grid_eq_rexp0),
      .grid_eq_rexp1       (grid_eq_rexp1),
      .grid_eq_rflag       (grid_eq_rflag),
      .grid_read_busy      (grid_read_busy),
      .grid_read_load      (grid_read_load)
  );

  snp_grid_read_gate_sva u_gate_sva (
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
      .grid_return_load({
        u_read.grid_valid_r2[2], u_read.grid_valid_r2[1], u_read.grid_valid_r2[0]
      }),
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

endmodule
