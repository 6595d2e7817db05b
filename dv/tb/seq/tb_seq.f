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
tb_seq.sv
