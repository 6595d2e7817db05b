-F ../../../rtl/snp_eq/snp_eq.f
+incdir+../../model
../../sva/snp_eq_sva.sv
tb_eq.sv
