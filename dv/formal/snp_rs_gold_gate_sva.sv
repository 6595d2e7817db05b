// Gold generator gate checker

module snp_rs_gold_gate_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        rs_gold_desc_load,
    input logic [61:0] rs_gold_desc_state,
    input logic        rs_gold_operand_load,
    input logic [51:0] rs_gold_operand_state,
    input logic        rs_gold_mul_load,
    input logic [ 1:0] rs_gold_mul_busy,
    input logic        rs_gold_sequence_load,
    input logic [61:0] rs_gold_sequence_state
);

  // Keep the last cycle's enables and contents
  logic        rst_q = 1'b0;
  logic        desc_load_q;
  logic        operand_load_q;
  logic        sequence_load_q;
  logic [61:0] desc_q;
  logic [51:0] operand_q;
  logic [61:0] sequence_q;

  always @(posedge clk) begin
    rst_q           <= rst_n;
    desc_load_q     <= rs_gold_desc_load;
    operand_load_q  <= rs_gold_operand_load;
    sequence_load_q <= rs_gold_sequence_load;
    desc_q          <= rs_gold_desc_state;
    operand_q       <= rs_gold_operand_state;
    sequence_q      <= rs_gold_sequence_state;
  end

  // A group may change only after a cycle in which its gate was open. The
  // multiplier has no load condition of its own, so its gate is checked against
  // the products in flight instead.
`ifdef FORMAL
  a_rs_desc_hold :
  assert property (@(posedge clk) !rst_n || !rst_q || desc_load_q || rs_gold_desc_state == desc_q);

  a_rs_operand_hold :
  assert property (@(posedge clk) !rst_n || !rst_q || operand_load_q ||
      rs_gold_operand_state == operand_q);

  a_rs_mul_wake :
  assert property (@(posedge clk) !rst_n || rs_gold_mul_busy == 2'd0 || rs_gold_mul_load);

  a_rs_sequence_hold :
  assert property (@(posedge clk) !rst_n || !rst_q || sequence_load_q ||
      rs_gold_sequence_state == sequence_q);
`else
  a_rs_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_q && !desc_load_q |-> rs_gold_desc_state == desc_q)
  else $error("snp_rs_gold: descriptor fields changed behind a closed gate");

  a_rs_operand_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_q && !operand_load_q |-> rs_gold_operand_state == operand_q)
  else $error("snp_rs_gold: operands changed behind a closed gate");

  a_rs_mul_wake :
  assert property (@(posedge clk) disable iff (!rst_n) rs_gold_mul_busy != 2'd0 |-> rs_gold_mul_load)
  else $error("snp_rs_gold: multiplier gated with a product in flight");

  a_rs_sequence_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_q && !sequence_load_q |-> rs_gold_sequence_state == sequence_q)
  else $error("snp_rs_gold: generators changed behind a closed gate");
`endif

endmodule
