snp_eq.v
+incdir+../include
-F ../common/common.f
snp_eq_seed.v
snp_eq_fnorm.v
snp_eq_cnorm.v
snp_eq_recip.v
snp_eq_pnorm.v
snp_eq_terms.v
snp_eq_ratio.v
snp_eq_solve.v
snp_eq_llr.v
snp_eq_out.v
snp_eq_scan.v
snp_eq_line.v
snp_eq_clocks.v
