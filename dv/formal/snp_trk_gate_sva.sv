// Tracking clock gate checkers

module snp_trk_gate_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_srst,
    input logic         seq_smp_boundary,
    input logic         fft_cp_valid,
    input logic         inverse_valid,
    input logic         chest_trk_valid,
    input logic         cfg_trk_clear,
    input logic         trk_close_due,
    input logic         trk_idle,
    input logic         cp_valid_s1,
    input logic         chest_valid_s1,
    input logic         close_start,
    input logic         close_busy,
    input logic         prof_busy,
    input logic         close_load,
    input logic [142:0] unit_state,
    input logic [ 17:0] profile_state,
    input logic [245:0] close_state
);

  logic         srst_q;
  logic         unit_gate;
  logic         unit_closed_q;
  logic         close_closed_q;
  logic [142:0] unit_state_q;
  logic [ 17:0] profile_state_q;
  logic [245:0] close_state_q;
  logic         work;

  // Model the enable that snp_seq and snp_top give the unit gate with gating on
  assign unit_gate = seq_srst || srst_q || !trk_idle || seq_smp_boundary || fft_cp_valid ||
      inverse_valid || chest_trk_valid || cfg_trk_clear || trk_close_due;

  assign work = cp_valid_s1 || chest_valid_s1 || close_start || close_busy || prof_busy;

  // Keep the state of the cycle before and whether its gate was closed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_q         <= 1'b0;
      unit_closed_q  <= 1'b0;
      close_closed_q <= 1'b0;
    end else begin
      srst_q         <= seq_srst;
      unit_closed_q  <= !unit_gate;
      close_closed_q <= !unit_gate || !close_load;
    end
  end

  always @(posedge clk) begin
    unit_state_q    <= unit_state;
    profile_state_q <= profile_state;
    close_state_q   <= close_state;
  end

`ifdef FORMAL
  a_trk_idle_work :
  assert property (@(posedge clk) !rst_n || !work || !trk_idle);

  a_trk_gate_unit :
  assert property (@(posedge clk) !rst_n || !unit_closed_q ||
                   unit_state == unit_state_q && profile_state == profile_state_q);

  a_trk_gate_close :
  assert property (@(posedge clk) !rst_n || !close_closed_q || close_state == close_state_q);
`else
  a_trk_idle_work :
  assert property (@(posedge clk) disable iff (!rst_n) work |-> !trk_idle)
  else $error("snp_trk: idle with work in flight");

  a_trk_gate_unit :
  assert property (@(posedge clk) disable iff (!rst_n) unit_closed_q |->
                   unit_state == unit_state_q && profile_state == profile_state_q)
  else $error("snp_trk: state changed across a closed unit gate");

  a_trk_gate_close :
  assert property (@(posedge clk) disable iff (!rst_n) close_closed_q |->
                   close_state == close_state_q)
  else $error("snp_trk: close engine changed across its closed gate");
`endif

endmodule
