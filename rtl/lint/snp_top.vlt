`verilator_config

// Outputs for snp_pss, snp_sss and snp_trk, which are not instantiated yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'fe_pss_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'fft_cp_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'grid_sss_*"

// The inverse-transform input is held idle, so its ready is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'fft_ifft_ready'*"

// Overrun flags reach the readers with each grid read, the summary has no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_top.v" -match "*'grid_overrun'*"
