-F ../../../rtl/snp_fe/snp_fe.f
+incdir+../../model
../../sva/snp_fe_sva.sv
../../sva/snp_fe_bind.sv
tb_fe.sv
