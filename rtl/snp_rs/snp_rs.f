+incdir+../include
-F ../common/common.f
snp_rs_gold_table.v
snp_rs_pattern.v
snp_rs_gold.v
snp_rs_scan.v
snp_rs.v
