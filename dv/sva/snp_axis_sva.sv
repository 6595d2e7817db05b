// AXI4-Stream output checker

module snp_axis_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [63:0] tdata,
    input logic [ 7:0] tkeep,
    input logic [ 3:0] tid,
    input logic [15:0] tuser,
    input logic        tlast
);

  logic [92:0] payload;
  logic        llr_keep;
  logic        minimum_llr;
  assign payload  = {tdata, tkeep, tid, tuser, tlast};
  assign llr_keep = (tkeep == 8'h03) || (tkeep == 8'h0F) || (tkeep == 8'hFF);

  // Flag a kept LLR byte of -128
  always_comb begin
    minimum_llr = 1'b0;
    for (int index = 0; index < 8; index++) begin
      if (tkeep[index] && tdata[8*index+:8] == 8'h80) minimum_llr = 1'b1;
    end
  end

  // Handshake
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("axis: tvalid unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("axis: tready unknown");

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(payload))
  else $error("axis: unknown payload with tvalid");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("axis: tvalid dropped before tready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(payload))
  else $error("axis: payload changed while waiting for tready");

  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("axis: tvalid high in reset");

  // Beat contents
  a_keep_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid |-> tkeep == 8'h00 || tkeep == 8'h03 || tkeep == 8'h0F || tkeep == 8'h3F
                   || tkeep == 8'hFF)
  else $error("axis: illegal tkeep %02h", tkeep);

  a_closing_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && tkeep == 8'h00 |-> tlast && tdata == 64'd0 && tuser == 16'h0001)
  else $error("axis: empty beat that is not a closing beat");

  a_position_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && tkeep != 8'h00 |-> !tuser[15] && tuser[14:11] < 4'd12
                   && tuser[10:6] < 5'd25 && tuser[5:2] < 4'd14)
  else $error("axis: RE position out of range in tuser %04h", tuser);

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && llr_keep |-> !minimum_llr)
  else $error("axis: LLR of -128");

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && !tready);
  c_closing :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready && tkeep == 8'h00);
  c_packet_end :
  cover property (@(posedge clk) disable iff (!rst_n) tvalid && tready && tlast);

endmodule
