// Gold generator gate checker bind

bind snp_rs_gold snp_rs_gold_gate_sva u_snp_rs_gold_gate_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rs_gold_desc_load(rs_gold_desc_load),
    .rs_gold_desc_state({
      rs_gold_pbch_s1,
      rs_gold_pdcch_s1,
      rs_gold_type2_s1,
      rs_gold_slot14_s1,
      rs_gold_sym1_s1,
      rs_gold_ssb_symbol_s1,
      rs_gold_nid_s1,
      rs_gold_nscid_s1,
      rs_gold_crb_s1,
      rs_gold_cell_s1,
      rs_gold_ibar1_s1
    }),
    .rs_gold_operand_load(rs_gold_operand_load),
    .rs_gold_operand_state({
      rs_gold_pbch_s2, rs_gold_mul_a_s2, rs_gold_mul_b_s2, rs_gold_low_s2, rs_gold_m_s2
    }),
    .rs_gold_mul_load(rs_gold_mul_load),
    .rs_gold_mul_busy({rs_gold_valid_s3, rs_gold_valid_s2}),
    .rs_gold_sequence_load(rs_gold_sequence_load),
    .rs_gold_sequence_state({rs_gold_x1, rs_gold_x2})
);
