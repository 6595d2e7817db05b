-F ../../../rtl/snp_top.f
+incdir+../../../rtl/include
+incdir+../../model
+incdir+.
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_fe_sva.sv
../../sva/snp_fe_bind.sv
../../sva/snp_fft_sva.sv
../../sva/snp_fft_bind.sv
../../sva/snp_grid_sva.sv
../../sva/snp_grid_bind.sv
../../sva/snp_rs_sva.sv
../../sva/snp_rs_bind.sv
../../sva/snp_chest_sva.sv
../../sva/snp_chest_bind.sv
../../sva/snp_eq_sva.sv
../../sva/snp_seq_sva.sv
../../sva/snp_seq_bind.sv
../../sva/snp_csr_sva.sv
../../sva/snp_csr_bind.sv
../../sva/snp_pss_sva.sv
../../sva/snp_pss_bind.sv
../../sva/snp_sss_sva.sv
../../sva/snp_sss_bind.sv
../../sva/snp_trk_sva.sv
../../sva/snp_trk_bind.sv
../../sva/snp_apb_sva.sv
../../sva/snp_axis_sva.sv
../../formal/snp_fifo_order_sva.sv
../../formal/snp_fifo_formal_bind.sv
../../formal/snp_seq_queue_sva.sv
../../formal/snp_seq_queue_formal_bind.sv
../../formal/snp_seq_gate_sva.sv
../../formal/snp_seq_job_sva.sv
../../formal/snp_seq_formal_bind.sv
../../formal/snp_seq_drx_sva.sv
../../formal/snp_seq_drx_formal_bind.sv
../../formal/snp_seq_search_gate_sva.sv
../../formal/snp_seq_search_gate_bind.sv
../../formal/snp_eq_out_sva.sv
../../formal/snp_eq_out_formal_bind.sv
../../formal/snp_grid_read_gate_sva.sv
../../formal/snp_grid_read_gate_bind.sv
../../formal/snp_rs_gold_gate_sva.sv
../../formal/snp_rs_gold_gate_bind.sv
tb_top_if.sv
tb_top_pkg.sv
tb_top_bind.sv
tb_top_gate.sv
tb_top_take.sv
tb_top_force.sv
tb_top_search_log.sv
tb_top.sv
