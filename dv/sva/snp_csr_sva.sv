// Register file checkers

module snp_csr_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       apb_pready,
    input logic       apb_pslverr,
    input logic       irq,
    input logic [3:0] csr_irq_status,
    input logic [3:0] csr_irq_mask,
    input logic       csr_push_req,
    input logic       seq_push_ack,
    input logic       seq_event_valid,
    input logic       csr_event_push,
    input logic       csr_event_drop,
    input logic       seq_srst,
    input logic       csr_srst_req,
    input logic       seq_gate_csr,
    input logic       seq_gate_core
);

  // Access answered only once the register file and sequencer clocks ran
  a_ready_clocked :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> $past(
      seq_gate_csr && seq_gate_core
  ))
  else $error("snp_csr: access answered before its clocks ran");

  // A write lands at the end of the ready cycle, so both clocks must run in it too
  a_ready_clocks_run :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> seq_gate_csr && seq_gate_core)
  else $error("snp_csr: access answered in a cycle with a stopped clock");

  // APB4 completion with one wait state
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("snp_csr: PREADY outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else $error("snp_csr: PSLVERR without PREADY");

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && !$past(
      apb_psel && apb_penable
  ) |-> !apb_pready ##1 apb_pready)
  else $error("snp_csr: access did not take exactly one wait state");

  a_ready_single :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |=> !apb_pready)
  else $error("snp_csr: PREADY held for two cycles");

  // Push handshake and interrupts
  a_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) csr_push_req |=> !csr_push_req)
  else $error("snp_csr: push requested twice in one access");

  a_push_answered :
  assert property (@(posedge clk) disable iff (!rst_n) csr_push_req |=> seq_push_ack && apb_pready)
  else $error("snp_csr: push access not completed on the answer");

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      (csr_irq_status & csr_irq_mask) != 4'd0
  ))
  else $error("snp_csr: irq does not follow IRQ_STATUS and IRQ_MASK");

  a_event_taken :
  assert property (@(posedge clk) disable iff (!rst_n) seq_event_valid |-> csr_event_push ^ csr_event_drop)
  else $error("snp_csr: event record neither stored nor counted as dropped");

  a_no_srst_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) seq_srst |-> !csr_srst_req)
  else $error("snp_csr: soft reset requested during the soft reset");

  c_event_drop :
  cover property (@(posedge clk) csr_event_drop);

endmodule

// Measurement FIFO
module snp_csr_meas_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       sss_meas_valid,
    input logic       trk_rec_valid,
    input logic       csr_trk_held,
    input logic [5:0] csr_meas_fill,
    input logic       csr_meas_write,
    input logic       csr_meas_drop,
    input logic       csr_meas_head_ok
);

  a_meas_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n) csr_meas_fill <= 6'd32)
  else $error("snp_csr: measurement FIFO holds %0d records", csr_meas_fill);

  a_meas_write_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(csr_meas_write && csr_meas_drop))
  else $error("snp_csr: record written and dropped in one cycle");

  a_meas_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_trk_held && sss_meas_valid |-> !trk_rec_valid)
  else $error("snp_csr: a held tracking record was replaced before it was written");

  a_meas_head_shown :
  assert property (@(posedge clk) disable iff (!rst_n) csr_meas_head_ok |-> csr_meas_fill != 6'd0)
  else $error("snp_csr: record shown from an empty FIFO");

  c_meas_drop :
  cover property (@(posedge clk) csr_meas_drop);

endmodule
