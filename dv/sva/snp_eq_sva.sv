// Checkers for snp_eq

module snp_eq_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_srst,
    input logic        axis_tvalid,
    input logic        axis_tready,
    input logic [63:0] axis_tdata,
    input logic [ 7:0] axis_tkeep,
    input logic [ 3:0] axis_tid,
    input logic [15:0] axis_tuser,
    input logic        axis_tlast,
    input logic        eq_grid_req,
    input logic        grid_eq_gnt,
    input logic        grid_eq_rvalid,
    input logic        eq_est_req,
    input logic        chest_est_rvalid,
    input logic [ 5:0] eq_issue_valid,
    input logic        eq_pass_valid,
    input logic        eq_second_valid,
    input logic [38:0] eq_beat_valid,
    input logic [ 6:0] eq_reserved,
    input logic        out_push,
    input logic [ 6:0] out_count,
    input logic        eq_closing,
    input logic        eq_job_done,
    input logic        eq_sym_done,
    input logic [ 3:0] scan_outstanding,
    input logic        eq_idle
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Hold a presented beat until it is accepted
  a_axis_stable :
  assert property (axis_tvalid && !axis_tready |=> axis_tvalid && $stable(
      {axis_tdata, axis_tkeep, axis_tid, axis_tuser, axis_tlast}
  ))
  else $error("snp_eq: AXI4-Stream beat changed while waiting");

  // Never send an LLR of -128
  a_no_minus_128 :
  assert property (axis_tvalid && axis_tkeep != 8'h3F |-> axis_tdata[7:0] != 8'h80 &&
      axis_tdata[15:8] != 8'h80)
  else $error("snp_eq: LLR of -128");

  // Grid data returns three cycles after each grant. The soft reset clears
  // the read pipeline of snp_grid, so it cancels the grants still in flight.
  a_grid_latency :
  assert property (disable iff (!rst_n || seq_srst) eq_grid_req && grid_eq_gnt |-> ##3 grid_eq_rvalid)
  else $error("snp_eq: grid data missing three cycles after the grant");

  // Estimates return five cycles after each request. The unit can sleep
  // through the answer to a read that the soft reset cancelled.
  a_est_latency :
  assert property (disable iff (!rst_n || seq_srst) eq_est_req |-> ##5 chest_est_rvalid)
  else $error("snp_eq: estimate missing five cycles after the request");

  // The grid word stage opens on the issue pipeline, not on grid_eq_rvalid
  a_grid_stage_data :
  assert property (eq_issue_valid[2] |-> grid_eq_rvalid)
  else $error("snp_eq: grid word stage opened without grid data");

  // The pass register opens on the issue pipeline, not on chest_est_rvalid
  a_pass_stage_data :
  assert property (eq_issue_valid[5] |-> chest_est_rvalid)
  else $error("snp_eq: pass register opened without an estimate");

  // Never idle with an RE or a beat inside the unit
  a_idle_in_flight :
  assert property (|eq_issue_valid || eq_pass_valid || eq_second_valid || |eq_beat_valid ||
      out_count != 7'd0 || axis_tvalid |-> !eq_idle)
  else $error("snp_eq: idle with an RE in flight");

  // Keep reservations within the output FIFO
  a_credit_bound :
  assert property (eq_reserved <= 7'd64)
  else $error("snp_eq: %0d beats reserved", eq_reserved);

  a_fifo_no_overflow :
  assert property (out_push |-> out_count < 7'd64)
  else $error("snp_eq: push into a full output FIFO");

  // No grid read while the soft reset is high
  a_srst_no_grid_req :
  assert property (seq_srst |-> !eq_grid_req)
  else $error("snp_eq: grid read during the soft reset");

  // Closing beats carry TLAST, the error flag and nothing else
  a_closing_beat :
  assert property (axis_tvalid && axis_tkeep == 8'h00 |-> axis_tlast && axis_tdata == 64'd0 &&
      axis_tuser == 16'h0001 && eq_closing)
  else $error("snp_eq: malformed closing beat");

  a_closing_in_srst :
  assert property (seq_srst |-> eq_closing)
  else $error("snp_eq: eq_closing low during the soft reset");

  // No job completion for a beat accepted while closing
  a_no_done_while_closing :
  assert property (eq_closing && axis_tvalid && axis_tready |=> !eq_job_done)
  else $error("snp_eq: eq_job_done for a beat accepted while closing");

  a_idle_quiet :
  assert property (eq_idle |-> !axis_tvalid && !eq_closing)
  else $error("snp_eq: idle with a beat or a closing pending");

  // Hold idle low through completions, so the gate cannot swallow them
  a_idle_done :
  assert property (eq_job_done || eq_sym_done |-> !eq_idle)
  else $error("snp_eq: idle while eq_job_done or eq_sym_done is presented");

  a_idle_after_accept :
  assert property (axis_tvalid && axis_tready |=> !eq_idle)
  else $error("snp_eq: idle in the cycle after a beat was accepted");

  // Count only estimate reads that are still in flight
  a_est_outstanding :
  assert property (scan_outstanding <= 4'd6)
  else $error("snp_eq: %0d estimate reads outstanding", scan_outstanding);

endmodule

bind snp_eq snp_eq_sva u_snp_eq_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_srst        (seq_srst),
    .axis_tvalid     (axis_tvalid),
    .axis_tready     (axis_tready),
    .axis_tdata      (axis_tdata),
    .axis_tkeep      (axis_tkeep),
    .axis_tid        (axis_tid),
    .axis_tuser      (axis_tuser),
    .axis_tlast      (axis_tlast),
    .eq_grid_req     (eq_grid_req),
    .grid_eq_gnt     (grid_eq_gnt),
    .grid_eq_rvalid  (grid_eq_rvalid),
    .eq_est_req      (eq_est_req),
    .chest_est_rvalid(chest_est_rvalid),
    .eq_issue_valid  (eq_issue_valid),
    .eq_pass_valid   (eq_pass_valid),
    .eq_second_valid (eq_second_valid),
    .eq_beat_valid   (eq_beat_valid),
    .eq_reserved     (eq_reserved),
    .out_push        (u_out.out_push),
    .out_count       (u_out.out_count),
    .eq_closing      (eq_closing),
    .eq_job_done     (eq_job_done),
    .eq_sym_done     (eq_sym_done),
    .scan_outstanding(u_scan.scan_outstanding),
    .eq_idle         (eq_idle)
);

// Checkers for the gated delay lines
module snp_eq_line_sva #(
    parameter integer DEPTH = 12,
    parameter integer TAPS  = 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic            seq_srst,
    input logic            line_write,
    input logic [TAPS-1:0] line_read
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Count the words each tap has still to read
  integer held[TAPS];

  always @(posedge clk or negedge rst_n) begin
    for (int tap = 0; tap < TAPS; tap++) begin
      if (!rst_n || seq_srst) held[tap] <= 0;
      else held[tap] <= held[tap] + int'(line_write) - int'(line_read[tap]);
    end
  end

  // Read only written words, and never overwrite a word a tap has not read
  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    a_line_read_written :
    assert property (line_read[tap] |-> held[tap] > 0)
    else $error("snp_eq: delay line tap %0d reads a word not yet written", tap);

    a_line_no_overwrite :
    assert property (line_write |-> held[tap] - int'(line_read[tap]) < DEPTH)
    else $error("snp_eq: delay line overwrites a word that tap %0d has not read", tap);
  end

endmodule

bind snp_eq_line snp_eq_line_sva #(
    .DEPTH(DEPTH),
    .TAPS (TAPS)
) u_snp_eq_line_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .seq_srst  (seq_srst),
    .line_write(line_write),
    .line_read (line_read)
);
