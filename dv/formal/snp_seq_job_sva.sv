// Dispatch outcome checkers

module snp_seq_job_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_queue_pop,
    input logic [191:0] seq_head_desc,
    input logic         seq_job_valid,
    input logic         seq_job_late,
    input logic [191:0] seq_job_desc,
    input logic         seq_event_valid,
    input logic [  3:0] seq_event_code
);

  `include "snp_regs.vh"

  logic         pop_q;
  logic [191:0] head_desc_q;
  logic         queue_dispatch;
  logic         queue_reject;

  // Keep the popped head
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q       <= 1'b0;
      head_desc_q <= 192'd0;
    end else begin
      pop_q       <= seq_queue_pop;
      head_desc_q <= seq_head_desc;
    end
  end

  assign queue_dispatch = seq_job_valid && !seq_job_late;
  assign queue_reject = seq_event_valid &&
      (seq_event_code == SNP_EV_LATE || seq_event_code == SNP_EV_NO_BANK);

`ifdef FORMAL
  a_job_pop_once :
  assert property (@(posedge clk) !rst_n || !pop_q || queue_dispatch != queue_reject);

  a_job_from_pop :
  assert property (@(posedge clk) !rst_n || !queue_dispatch || pop_q);

  a_job_desc :
  assert property (@(posedge clk) !rst_n || !queue_dispatch || seq_job_desc == head_desc_q);
`else
  a_job_pop_once :
  assert property (@(posedge clk) disable iff (!rst_n) pop_q |-> queue_dispatch != queue_reject)
  else $error("snp_seq: popped job dispatched %0b and rejected %0b", queue_dispatch, queue_reject);

  a_job_from_pop :
  assert property (@(posedge clk) disable iff (!rst_n) queue_dispatch |-> pop_q)
  else $error("snp_seq: dispatch without a queue pop");

  a_job_desc :
  assert property (@(posedge clk) disable iff (!rst_n) queue_dispatch |-> seq_job_desc == head_desc_q)
  else $error("snp_seq: dispatched descriptor differs from the queue head");
`endif

endmodule
