+incdir+../include
-f ../common/common.f
snp_chest_cos.v
snp_chest_coef.v
snp_chest_interp.v
snp_chest_recip.v
snp_chest_mean.v
snp_chest_phase.v
snp_chest_ctl.v
snp_chest_rotate.v
snp_chest_noise.v
snp_chest_meas.v
snp_chest_trk.v
snp_chest_ifft.v
snp_chest_taps.v
snp_chest_filt.v
snp_chest_buf.v
snp_chest.v
