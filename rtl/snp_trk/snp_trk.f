+incdir+../include
-f ../common/common.f
snp_trk_cordic.v
snp_trk_profile.v
snp_trk_close.v
snp_trk.v
