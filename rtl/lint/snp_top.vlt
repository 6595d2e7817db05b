`verilator_config

// Candidate metrics rank the candidates inside snp_pss, and the search records carry the SSS metric
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'pss_cand_metric'*"

// Overrun flags reach the readers with each grid read, the summary has no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'grid_overrun'*"

// The search takes its own copy of each candidate at the marker, so the fresh flags are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'pss_cand_fresh'*"
