// APB4 checker

module snp_apb_sva #(
    parameter int ADDR_W   = 12,
    parameter int DATA_W   = 32,
    parameter int ONE_WAIT = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [  ADDR_W-1:0] paddr,
    input logic [  DATA_W-1:0] pwdata,
    input logic [DATA_W/8-1:0] pstrb,
    input logic [         2:0] pprot,
    input logic [  DATA_W-1:0] prdata,
    input logic                pready,
    input logic                pslverr
);

  logic access_end;
  assign access_end = psel && penable && pready;

  // Requester side
  a_psel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}))
  else $error("apb: psel or penable unknown");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("apb: penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("apb: setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(penable) |-> $past(psel && !penable))
  else $error("apb: access phase without a setup phase");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {pwrite, paddr, pprot}
  ) && !(pwrite && $isunknown(
      {pwdata, pstrb}
  )))
  else $error("apb: unknown request fields");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !access_end |=> $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else $error("apb: request changed before the access ended");

  a_select_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable)
  else $error("apb: access dropped before pready");

  // Completer side
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("apb: pready unknown in an access phase");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) access_end |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("apb: unknown pslverr or read data at the end of an access");

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr)
  else $error("apb: pready or pslverr high in reset");

  if (ONE_WAIT != 0) begin : g_wait
    a_one_wait_state :
    assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready)
    else $error("apb: pready high in the first cycle of the access phase");
  end

  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) access_end && pwrite && pslverr);
  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) access_end && !pwrite && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) access_end ##1 psel && !penable);

endmodule
