+incdir+../include
-F ../common/common.f
../snp_rs/snp_rs_gold_table.v
../snp_rs/snp_rs_gold.v
../snp_chest/snp_chest_cos.v
../snp_chest/snp_chest_phase.v
snp_sss_ctl.v
snp_sss_rotate.v
snp_sss_read.v
snp_sss_front.v
snp_sss_dmrs.v
snp_sss_corr.v
snp_sss_meas.v
snp_sss_pbch.v
snp_sss_wrap.v
snp_sss.v
