-F ../../../rtl/snp_chest/snp_chest.f
+incdir+../../model
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_chest_sva.sv
../../sva/snp_chest_bind.sv
tb_chest.sv
