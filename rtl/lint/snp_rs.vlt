`verilator_config

// The symbol number already names the second symbol of a pair, the flag is kept for the checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs.v" -match "*chest_rs_second*"

// Each channel leaves the outputs it has no use for
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs.v" -match "*rs_dmrs_empty*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs.v" -match "*rs_data_kprime*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs.v" -match "*rs_data_advance*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs.v" -match "*rs_data_ssb_symbol*"

// c_init keeps the product modulo 2^14, the descriptor carries fields for other units
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs_gold.v" -match "*rs_gold_product*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs_gold.v" -match "*rs_gold_desc*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_rs/snp_rs_pattern.v" -match "*rs_pat_desc*"

