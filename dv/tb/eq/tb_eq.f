-F ../../../rtl/snp_eq/snp_eq.f
+incdir+../../model
../../sva/snp_eq_sva.sv
../../formal/snp_eq_out_sva.sv
../../formal/snp_eq_out_formal_bind.sv
../common/tb_complex_pkg.sv
tb_eq.sv
