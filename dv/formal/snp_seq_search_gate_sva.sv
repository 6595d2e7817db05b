// Search table gate checkers

module snp_seq_search_gate_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       seq_smp_sym_start,
    input logic [3:0] seq_smp_sym
);

  // Every symbol start opens the gate of one symbol table word
`ifdef FORMAL
  a_search_sym_gate :
  assert property (@(posedge clk) !rst_n || !seq_smp_sym_start || seq_smp_sym < 4'd14);
`else
  a_search_sym_gate :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_sym_start |-> seq_smp_sym < 4'd14)
  else $error("snp_seq_search: symbol start outside the symbol table");
`endif

endmodule
