`verilator_config

// Candidate metrics rank the candidates inside snp_pss, and the search records carry the SSS metric
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'pss_cand_metric'*"

// Overrun flags reach the readers with each grid read, the summary has no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'grid_overrun'*"

// snp_grid, snp_chest, snp_eq, snp_pss and snp_sss sleep their RAMs from their own state and have no sleep input yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'seq_ram_sleep'*"
