+incdir+../common
-F ../../../rtl/snp_pss/snp_pss.f
../../sva/snp_pss_sva.sv
../../sva/snp_pss_bind.sv
tb_pss.sv
