// Job queue formal harness

module snp_seq_queue_formal (
    input logic         clk,
    input logic         rst_n,
    input logic         seq_clear,
    input logic         csr_push_req,
    input logic [191:0] csr_push_desc,
    input logic [  1:0] seq_slot_open,
    input logic [127:0] seq_slot_t,
    input logic [ 27:0] seq_slot_capture,
    input logic [ 27:0] seq_slot_pdcch_syms,
    input logic [  1:0] seq_slot_pdsch,
    input logic         seq_queue_pop
);

  logic         started = 1'b0;
  logic         seq_push_ack;
  logic [  1:0] seq_push_status;
  logic         seq_late_valid;
  logic         seq_late_bank;
  logic [191:0] seq_late_desc;
  logic         seq_head_valid;
  logic [191:0] seq_head_desc;
  logic [  3:0] seq_queue_count;
  logic         seq_push_full;
  logic         seq_push_malformed;
  logic         seq_push_order;

  // Start in reset
  always @(posedge clk) started <= 1'b1;

  // Hold the inputs to what snp_csr and the dispatcher drive. snp_csr sends no
  // push during the soft reset, and a_seq_pop_from_head proves the pop rule.
  always @(*) begin
    if (!started) assume (!rst_n);
    assume (!(csr_push_req && seq_clear));
    assume (!seq_queue_pop || seq_head_valid);
  end

  snp_seq_queue u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .test_en            (1'b0),
      .seq_clear          (seq_clear),
      .csr_push_req       (csr_push_req),
      .csr_push_desc      (csr_push_desc),
      .seq_slot_open      (seq_slot_open),
      .seq_slot_t         (seq_slot_t),
      .seq_slot_capture   (seq_slot_capture),
      .seq_slot_pdcch_syms(seq_slot_pdcch_syms),
      .seq_slot_pdsch     (seq_slot_pdsch),
      .seq_queue_pop      (seq_queue_pop),
      .seq_push_ack       (seq_push_ack),
      .seq_push_status    (seq_push_status),
      .seq_late_valid     (seq_late_valid),
      .seq_late_bank      (seq_late_bank),
      .seq_late_desc      (seq_late_desc),
      .seq_head_valid     (seq_head_valid),
      .seq_head_desc      (seq_head_desc),
      .seq_queue_count    (seq_queue_count),
      .seq_push_full      (seq_push_full),
      .seq_push_malformed (seq_push_malformed),
      .seq_push_order     (seq_push_order)
  );

endmodule
