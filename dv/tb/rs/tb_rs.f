+incdir+../common
-F ../../../rtl/snp_rs/snp_rs.f
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_rs_sva.sv
../../sva/snp_rs_bind.sv
../../formal/snp_rs_gold_gate_sva.sv
../../formal/snp_rs_gold_gate_bind.sv
tb_rs.sv
