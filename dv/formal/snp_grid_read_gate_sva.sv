// Grid read gate checker

module snp_grid_read_gate_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  2:0] grid_read_req,
    input logic [  8:0] grid_read_valid,
    input logic         grid_read_load,
    input logic [  2:0] grid_request_load,
    input logic [ 80:0] grid_request_state,
    input logic [  2:0] grid_delay_load,
    input logic [ 50:0] grid_delay_state,
    input logic [  2:0] grid_return_load,
    input logic [230:0] grid_return_state
);

  // Keep the last cycle's enables and contents
  logic           rst_q = 1'b0;
  logic           read_load_q;
  logic   [  2:0] request_load_q;
  logic   [  2:0] delay_load_q;
  logic   [  2:0] return_load_q;
  logic   [371:0] read_state_q;
  logic   [ 80:0] request_q;
  logic   [ 50:0] delay_q;
  logic   [230:0] return_q;
  logic   [371:0] read_state;
  logic   [  2:0] request_kept;
  logic   [  2:0] delay_kept;
  logic   [  2:0] return_kept;
  integer         reader;

  assign read_state = {grid_read_valid, grid_request_state, grid_delay_state, grid_return_state};

  always @(posedge clk) begin
    rst_q          <= rst_n;
    read_load_q    <= grid_read_load;
    request_load_q <= grid_request_load;
    delay_load_q   <= grid_delay_load;
    return_load_q  <= grid_return_load;
    read_state_q   <= read_state;
    request_q      <= grid_request_state;
    delay_q        <= grid_delay_state;
    return_q       <= grid_return_state;
  end

  // Find the readers whose fields held or whose gate was open
  always @(*) begin
    for (reader = 0; reader < 3; reader = reader + 1) begin
      request_kept[reader] = request_load_q[reader] ||
          grid_request_state[27*reader+:27] == request_q[27*reader+:27];
      delay_kept[reader] = delay_load_q[reader] ||
          grid_delay_state[17*reader+:17] == delay_q[17*reader+:17];
      return_kept[reader] = return_load_q[reader] ||
          grid_return_state[77*reader+:77] == return_q[77*reader+:77];
    end
  end

  // The read side wakes for every request and stays awake while a read is inside
`ifdef FORMAL
  a_grid_read_wake :
  assert property (@(posedge clk) !rst_n || grid_read_req == 3'd0 && grid_read_valid == 9'd0 ||
      grid_read_load);

  a_grid_read_hold :
  assert property (@(posedge clk) !rst_n || !rst_q || read_load_q || read_state == read_state_q);

  a_grid_request_hold :
  assert property (@(posedge clk) !rst_n || !rst_q || request_kept == 3'b111);

  a_grid_delay_hold :
  assert property (@(posedge clk) !rst_n || !rst_q || delay_kept == 3'b111);

  a_grid_return_hold :
  assert property (@(posedge clk) !rst_n || !rst_q || return_kept == 3'b111);
`else
  a_grid_read_wake :
  assert property (@(posedge clk) disable iff (!rst_n)
      grid_read_req != 3'd0 || grid_read_valid != 9'd0 |-> grid_read_load)
  else $error("snp_grid: read side gated with a request or a read inside");

  a_grid_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_q && !read_load_q |-> read_state == read_state_q)
  else $error("snp_grid: read side changed behind a closed gate");

  a_grid_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_q |-> request_kept == 3'b111)
  else $error("snp_grid: request fields changed behind a closed gate");

  a_grid_delay_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_q |-> delay_kept == 3'b111)
  else $error("snp_grid: delayed fields changed behind a closed gate");

  a_grid_return_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rst_q |-> return_kept == 3'b111)
  else $error("snp_grid: returned word changed behind a closed gate");
`endif

endmodule
