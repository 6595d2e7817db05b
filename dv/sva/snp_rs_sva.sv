// Reference-signal checker

module snp_rs_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_srst,
    input logic         chest_rs_start,
    input logic [191:0] chest_rs_desc,
    input logic [  3:0] chest_rs_sym,
    input logic         chest_rs_second,
    input logic         rs_dmrs_valid,
    input logic         chest_rs_ready,
    input logic [  8:0] rs_dmrs_sc,
    input logic [  1:0] rs_dmrs_ref,
    input logic         rs_dmrs_kprime,
    input logic         rs_dmrs_last,
    input logic         eq_rs_start,
    input logic         rs_data_valid,
    input logic         eq_rs_ready,
    input logic [  8:0] rs_data_sc,
    input logic         rs_data_last,
    input logic         rs_data_empty,
    input logic         rs_idle
);

  localparam logic [8:0] SC_LIMIT = 9'd300;
  localparam int DOUBLE_BIT = 96 + 25;
  localparam int DMRS_POS_LSB = 128 + 17;

  logic [13:0] dmrs_pos;
  logic [ 3:0] first_of_pair;
  assign dmrs_pos = chest_rs_desc[DMRS_POS_LSB+:14];
  assign first_of_pair = chest_rs_sym - 4'd1;

  logic [12:0] dmrs_payload;
  logic [ 9:0] data_payload;
  assign dmrs_payload = {rs_dmrs_sc, rs_dmrs_ref, rs_dmrs_kprime, rs_dmrs_last};
  assign data_payload = {rs_data_sc, rs_data_last};

  // Subcarrier of the previous RE of the open stream
  logic       dmrs_open;
  logic       data_open;
  logic [8:0] dmrs_previous;
  logic [8:0] data_previous;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmrs_open <= 1'b0;
      data_open <= 1'b0;
      dmrs_previous <= '0;
      data_previous <= '0;
    end else if (seq_srst) begin
      dmrs_open <= 1'b0;
      data_open <= 1'b0;
    end else begin
      if (chest_rs_start) dmrs_open <= 1'b0;
      else if (rs_dmrs_valid && chest_rs_ready) begin
        dmrs_open <= !rs_dmrs_last;
        dmrs_previous <= rs_dmrs_sc;
      end
      if (eq_rs_start) data_open <= 1'b0;
      else if (rs_data_valid && eq_rs_ready) begin
        data_open <= !rs_data_last;
        data_previous <= rs_data_sc;
      end
    end
  end

  // Handshake rules
  a_dmrs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rs_dmrs_valid
  ) && (rs_dmrs_valid -> !$isunknown(
      dmrs_payload
  )))
  else $error("snp_rs: unknown DMRS valid or payload");

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rs_data_valid, rs_data_empty, rs_idle}
  ) && (rs_data_valid -> !$isunknown(
      data_payload
  )))
  else $error("snp_rs: unknown data valid, empty or payload");

  a_dmrs_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      rs_dmrs_valid && !chest_rs_ready && !chest_rs_start |=> rs_dmrs_valid && $stable(
      dmrs_payload
  ))
  else $error("snp_rs: DMRS RE changed while waiting");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      rs_data_valid && !eq_rs_ready && !eq_rs_start |=> rs_data_valid && $stable(
      data_payload
  ))
  else $error("snp_rs: data RE changed while waiting");

  // Stream shape
  a_dmrs_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_dmrs_valid && chest_rs_ready && rs_dmrs_last |=> !rs_dmrs_valid)
  else $error("snp_rs: DMRS valid after the last RE");

  a_data_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_data_valid && eq_rs_ready && rs_data_last |=> !rs_data_valid)
  else $error("snp_rs: data valid after the last RE");

  a_dmrs_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_dmrs_valid && dmrs_open |-> rs_dmrs_sc > dmrs_previous)
  else $error("snp_rs: DMRS subcarriers out of order");

  a_data_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_data_valid && data_open |-> rs_data_sc > data_previous)
  else $error("snp_rs: data subcarriers out of order");

  a_dmrs_range :
  assert property (@(posedge clk) disable iff (!rst_n) rs_dmrs_valid |-> rs_dmrs_sc < SC_LIMIT)
  else $error("snp_rs: DMRS subcarrier outside the carrier");

  a_data_range :
  assert property (@(posedge clk) disable iff (!rst_n) rs_data_valid |-> rs_data_sc < SC_LIMIT)
  else $error("snp_rs: data subcarrier outside the carrier");

  a_empty_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_data_empty |-> !rs_data_valid ##1 !rs_data_empty)
  else $error("snp_rs: empty pulse with valid or longer than a cycle");

  // Requests arrive only on a closed channel
  a_dmrs_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) chest_rs_start |-> !rs_dmrs_valid)
  else $error("snp_rs: DMRS start while a stream is open");

  a_data_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) eq_rs_start |-> !rs_data_valid)
  else $error("snp_rs: data start while a stream is open");

  a_second_follows_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      chest_rs_start && chest_rs_second |->
      chest_rs_sym != 4'd0 && chest_rs_desc[DOUBLE_BIT] && dmrs_pos[first_of_pair])
  else $error("snp_rs: second symbol without a double-symbol pair before it");

  // Resets and idle
  a_quiet_after_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_srst |=> !rs_dmrs_valid && !rs_data_valid && !rs_data_empty)
  else $error("snp_rs: output after the soft reset");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rs_idle |-> !rs_dmrs_valid && !rs_data_valid)
  else $error("snp_rs: idle with an RE presented");

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      chest_rs_start || eq_rs_start |=> !rs_idle)
  else $error("snp_rs: idle right after a start");

  a_idle_stream_open :
  assert property (@(posedge clk) disable iff (!rst_n || seq_srst)
      dmrs_open || data_open |-> !rs_idle)
  else $error("snp_rs: idle with a stream open");

  a_idle_on_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rs_data_empty |-> !rs_idle)
  else $error("snp_rs: idle while the empty pulse is presented");

  c_both_channels :
  cover property (@(posedge clk) disable iff (!rst_n) rs_dmrs_valid && rs_data_valid);

  c_dmrs_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rs_dmrs_valid && !chest_rs_ready);

  c_data_empty :
  cover property (@(posedge clk) disable iff (!rst_n) rs_data_empty);

endmodule
