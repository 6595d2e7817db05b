+incdir+../include
-f ../common/common.f
snp_pss_taps.v
snp_pss_ref.v
snp_pss_atan.v
snp_pss_log.v
snp_pss_decim.v
snp_pss_corr.v
snp_pss_power.v
snp_pss_peak.v
snp_pss_cordic.v
snp_pss_list.v
snp_pss_measure.v
snp_pss_merge.v
snp_pss_select.v
snp_pss_publish.v
snp_pss_table.v
snp_pss.v
