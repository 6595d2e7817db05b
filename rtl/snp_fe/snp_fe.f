+incdir+../include
-f ../common/common.f
snp_fe_mul.v
snp_fe_dc.v
snp_fe_iq.v
snp_fe_path.v
snp_fe_sym.v
snp_fe.v
