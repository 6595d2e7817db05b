// Search table gate checkers

module snp_seq_search_gate_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       seq_smp_sym_start,
    input logic       seq_sym_gate_en
);

`ifdef FORMAL
  a_search_sym_gate :
  assert property (@(posedge clk) !rst_n || !seq_smp_sym_start || seq_sym_gate_en);
`else
  a_search_sym_gate :
  assert property (@(posedge clk) disable iff (!rst_n) seq_smp_sym_start |-> seq_sym_gate_en)
  else $error("snp_seq_search: symbol table gate closed on a symbol start");
`endif

endmodule
