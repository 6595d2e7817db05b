+incdir+../../../rtl/include
+incdir+.
-F ../../../rtl/snp_seq/snp_seq.f
-F ../../../rtl/snp_csr/snp_csr.f
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_seq_sva.sv
../../sva/snp_seq_bind.sv
../../sva/snp_csr_sva.sv
../../sva/snp_csr_bind.sv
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
../../formal/snp_seq_srst_sva.sv
../../formal/snp_seq_srst_bind.sv
tb_seq.sv
