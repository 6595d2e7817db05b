../../../rtl/snp_pss/snp_pss_ref.v
tb_pss_ref.sv
