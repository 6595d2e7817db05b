// Output packet checkers

module snp_eq_out_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        eq_closing,
    input logic        axis_tvalid,
    input logic        axis_tready,
    input logic [63:0] axis_tdata,
    input logic [ 7:0] axis_tkeep,
    input logic [ 3:0] axis_tid,
    input logic [15:0] axis_tuser,
    input logic        axis_tlast
);

  `include "snp_defs.vh"

  localparam [15:0] CLOSE_USER = 16'd1 << SNP_TUSER_ERROR_BIT;

  logic          accept;
  logic   [92:0] payload;
  logic   [92:0] payload_q;
  logic          hold_q;
  logic          srst_q;
  logic   [15:0] model_open;
  logic   [15:0] model_open_next;
  logic          old_beat;
  logic          closing;
  logic   [ 3:0] lowest_open;
  logic          close_beat_ok;
  integer        tag;

  assign accept  = axis_tvalid && axis_tready;
  assign payload = {axis_tdata, axis_tkeep, axis_tid, axis_tuser, axis_tlast};

  // Keep the open tags from the accepted beats
  always @(*) begin
    model_open_next = model_open;
    if (accept) model_open_next[axis_tid] = !axis_tlast;
    lowest_open = 4'd0;
    for (tag = 15; tag >= 0; tag = tag - 1) begin
      if (model_open[tag]) lowest_open = 4'(tag);
    end
  end

  // Follow the beat held over the soft reset and the closing beats after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q  <= 93'd0;
      hold_q     <= 1'b0;
      srst_q     <= 1'b0;
      model_open <= 16'd0;
      old_beat   <= 1'b0;
      closing    <= 1'b0;
    end else begin
      payload_q  <= payload;
      hold_q     <= axis_tvalid && !axis_tready;
      srst_q     <= seq_srst;
      model_open <= model_open_next;
      old_beat   <= (seq_srst || old_beat) && axis_tvalid && !axis_tready;
      closing    <= seq_srst || closing && (old_beat && !accept || model_open_next != 16'd0);
    end
  end

  wire close_busy = seq_srst || closing && (old_beat || model_open != 16'd0);

  assign close_beat_ok = axis_tlast && model_open[axis_tid] && axis_tid == lowest_open &&
      axis_tkeep == 8'd0 && axis_tdata == 64'd0 && axis_tuser == CLOSE_USER;

`ifdef FORMAL
  a_out_stable :
  assert property (@(posedge clk) !rst_n || !hold_q || axis_tvalid && payload == payload_q);

  a_out_close_beat :
  assert property (@(posedge clk) !rst_n || !(closing && !seq_srst && !old_beat && axis_tvalid) ||
      close_beat_ok);

  a_out_close_progress :
  assert property (@(posedge clk) !rst_n ||
      !(closing && !seq_srst && !srst_q && !old_beat && model_open != 16'd0) || axis_tvalid);

  a_out_close_busy :
  assert property (@(posedge clk) !rst_n || eq_closing == close_busy);
`else
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_tvalid && !axis_tready |=> axis_tvalid && $stable(
      payload
  ))
  else $error("snp_eq_out: beat changed while waiting");

  a_out_close_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && !seq_srst && !old_beat && axis_tvalid |-> close_beat_ok)
  else
    $error(
        "snp_eq_out: beat for tag %0d is not the closing beat of tag %0d", axis_tid, lowest_open
    );

  a_out_close_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      closing && !seq_srst && !srst_q && !old_beat && model_open != 16'd0 |-> axis_tvalid)
  else $error("snp_eq_out: closing beat missing with tags %h open", model_open);

  a_out_close_busy :
  assert property (@(posedge clk) disable iff (!rst_n) eq_closing == close_busy)
  else $error("snp_eq_out: eq_closing is %0b, expected %0b", eq_closing, close_busy);
`endif

endmodule
