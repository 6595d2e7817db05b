// Job queue checkers

module snp_seq_queue_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_clear,
    input logic         csr_push_req,
    input logic [191:0] csr_push_desc,
    input logic         seq_queue_pop,
    input logic         seq_push_ack,
    input logic [  1:0] seq_push_status,
    input logic         seq_late_valid,
    input logic         seq_head_valid,
    input logic [191:0] seq_head_desc,
    input logic [  3:0] seq_queue_count,
    input logic [  2:0] seq_queue_head,
    input logic [  2:0] seq_queue_tail,
    input logic         seq_enqueue,
    input logic [  7:0] seq_queue_gate_en,
    input logic [191:0] seq_queue_entry  [0:7]
);

  localparam [1:0] PUSH_QUEUED = 2'd0;
  localparam [1:0] PUSH_FULL = 2'd1;
  localparam [4:0] QUEUE_FULL = 5'd8;

  logic         push_q;
  logic [191:0] desc_q;
  logic         clear_q;
  logic         pop_q;
  logic [  4:0] expected_q;
  logic         queued;
  logic [  4:0] expected_count;
  logic         tracked;
  logic [  4:0] tracked_ahead;
  logic [191:0] tracked_desc;
  logic         track_pick;
  logic         track_live;
  logic [  4:0] track_ahead_now;
  logic [191:0] track_desc_now;
  logic         track_leaves;

  // Pick the tracked job
`ifdef FORMAL
  (* anyseq *) logic formal_pick;
  assign track_pick = formal_pick;
`else
  always @(posedge clk) track_pick <= $urandom_range(3) == 0;
`endif

  // Read each push outcome from the answer a cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q     <= 1'b0;
      desc_q     <= 192'd0;
      clear_q    <= 1'b0;
      pop_q      <= 1'b0;
      expected_q <= 5'd0;
    end else begin
      push_q     <= csr_push_req;
      desc_q     <= csr_push_desc;
      clear_q    <= seq_clear;
      pop_q      <= seq_queue_pop;
      expected_q <= expected_count;
    end
  end

  assign queued = push_q && !clear_q && seq_push_status == PUSH_QUEUED && !seq_late_valid;
  assign expected_count = clear_q ? 5'd0 : expected_q + 5'(queued) - 5'(pop_q);

  // Follow one queued job to the head
  assign track_live = tracked || queued && track_pick;
  assign track_ahead_now = tracked ? tracked_ahead : expected_q - 5'(pop_q);
  assign track_desc_now = tracked ? tracked_desc : desc_q;
  assign track_leaves = track_live && seq_queue_pop && track_ahead_now == 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked       <= 1'b0;
      tracked_ahead <= 5'd0;
      tracked_desc  <= 192'd0;
    end else if (seq_clear || track_leaves) begin
      tracked <= 1'b0;
    end else if (track_live) begin
      tracked       <= 1'b1;
      tracked_ahead <= track_ahead_now - 5'(seq_queue_pop);
      tracked_desc  <= track_desc_now;
    end
  end

`ifdef FORMAL
  a_queue_gate_open :
  assert property (@(posedge clk) !rst_n ||
      seq_queue_gate_en == (seq_enqueue ? 8'd1 << seq_queue_tail : 8'd0));

  a_queue_answer :
  assert property (@(posedge clk) !rst_n || seq_push_ack == push_q);

  a_queue_count :
  assert property (@(posedge clk) !rst_n || 5'(seq_queue_count) == expected_count);

  a_queue_count_range :
  assert property (@(posedge clk) !rst_n || seq_queue_count <= 4'd8);

  a_queue_empty_exact :
  assert property (@(posedge clk) !rst_n || seq_head_valid == (expected_count != 5'd0));

  a_queue_full_refused :
  assert property (@(posedge clk) !rst_n || !(push_q && expected_q == QUEUE_FULL) ||
      seq_push_status != PUSH_QUEUED || seq_late_valid);

  a_queue_full_reported :
  assert property (@(posedge clk) !rst_n || !(seq_push_ack && seq_push_status == PUSH_FULL) ||
      expected_q == QUEUE_FULL);

  a_queue_order :
  assert property (@(posedge clk) !rst_n || !track_leaves || seq_head_desc == track_desc_now);

  a_queue_kept :
  assert property (@(posedge clk) !rst_n || !tracked || 5'(seq_queue_count) > tracked_ahead);

  h_queue_pointers :
  assert property (@(posedge clk) !rst_n || seq_queue_tail - seq_queue_head == seq_queue_count[2:0]);

  h_queue_entry :
  assert property (@(posedge clk) !rst_n || !tracked ||
      seq_queue_entry[seq_queue_head+tracked_ahead[2:0]] == tracked_desc);

  h_queue_head_copy :
  assert property (@(posedge clk) !rst_n || seq_queue_count == 4'd0 ||
      seq_head_desc == seq_queue_entry[seq_queue_head]);
`else
  a_queue_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_queue_gate_en == (seq_enqueue ? 8'd1 << seq_queue_tail : 8'd0))
  else $error("snp_seq_queue: entry gate other than the tail's on a push");

  a_queue_answer :
  assert property (@(posedge clk) disable iff (!rst_n) seq_push_ack == push_q)
  else $error("snp_seq_queue: push answered %0b, pushed %0b", seq_push_ack, push_q);

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(seq_queue_count) == expected_count)
  else $error("snp_seq_queue: %0d jobs queued, expected %0d", seq_queue_count, expected_count);

  a_queue_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) seq_queue_count <= 4'd8)
  else $error("snp_seq_queue: %0d jobs queued", seq_queue_count);

  a_queue_empty_exact :
  assert property (@(posedge clk) disable iff (!rst_n) seq_head_valid == (expected_count != 5'd0))
  else $error("snp_seq_queue: head valid %0b with %0d jobs", seq_head_valid, expected_count);

  a_queue_full_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_q && expected_q == QUEUE_FULL |-> seq_push_status != PUSH_QUEUED || seq_late_valid)
  else $error("snp_seq_queue: job queued on a full queue");

  a_queue_full_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_push_ack && seq_push_status == PUSH_FULL |-> expected_q == QUEUE_FULL)
  else $error("snp_seq_queue: full reported with %0d jobs", expected_q);

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_leaves |-> seq_head_desc == track_desc_now)
  else $error("snp_seq_queue: tracked job left out of order");

  a_queue_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked |-> 5'(seq_queue_count) > tracked_ahead)
  else $error("snp_seq_queue: tracked job lost");

  h_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_queue_tail - seq_queue_head == seq_queue_count[2:0])
  else $error("snp_seq_queue: pointers disagree with the count");

  h_queue_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked |-> seq_queue_entry[seq_queue_head+tracked_ahead[2:0]] == tracked_desc)
  else $error("snp_seq_queue: tracked entry overwritten");

  h_queue_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_queue_count != 4'd0 |-> seq_head_desc == seq_queue_entry[seq_queue_head])
  else $error("snp_seq_queue: head copy differs from the head entry");
`endif

endmodule
