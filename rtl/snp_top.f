+incdir+include
-f common/common.f
-f snp_seq/snp_seq.f
-f snp_csr/snp_csr.f
-f snp_fe/snp_fe.f
-f snp_fft/snp_fft.f
-f snp_grid/snp_grid.f
-f snp_rs/snp_rs.f
-f snp_chest/snp_chest.f
-f snp_eq/snp_eq.f
-f snp_pss/snp_pss.f
-f snp_sss/snp_sss.f
-f snp_trk/snp_trk.f
snp_top.v
