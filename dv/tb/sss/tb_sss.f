+incdir+../common
-F ../../../rtl/snp_sss/snp_sss.f
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_sss_sva.sv
../../sva/snp_sss_bind.sv
tb_sss.sv
