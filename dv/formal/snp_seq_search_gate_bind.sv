// Search table gate checker bind

bind snp_seq_search snp_seq_search_gate_sva u_snp_seq_search_gate_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_smp_sym_start(seq_smp_sym_start),
    .seq_smp_sym      (seq_smp_sym)
);
