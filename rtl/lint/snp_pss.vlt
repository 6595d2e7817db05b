`verilator_config

// The tap queue level, the drop flags and the walk flag are read by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss.v" -match "*'dec_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss.v" -match "*'tap_drop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss.v" -match "*'dec_drop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss.v" -match "*'power_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_decim.v" -match "*'queue_count'*"
// A rounded half-window sum is at most 1,267 in magnitude, so it fits 13 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_corr.v" -match "*'round_*'*"
// Threshold times energy is below 2^23, so the sign bit of the product is always zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_peak.v" -match "*'bound_s3'*"
// The logarithm keeps the eight bits below the leading one
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_log.v" -match "*'aligned'*"
// The normalized product fits 17 bits and the clamped CFO fits 16 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_cordic.v" -match "*'scaled_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_cordic.v" -match "*'cfo_wide'*"
// A half sum is at most 1,267 in magnitude, so a square of two fits 23 bits and a cross product 22
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_power.v" -match "*'square_s3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_power.v" -match "*'cross_s3'*"
// The merge and the selection read only some fields of the shared track list ports
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_merge.v" -match "*'pss_port_a'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_select.v" -match "*'pss_port_a'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_select.v" -match "*'pss_port_b'*"
// The candidate hypothesis and the replacement flag are read by the testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_select.v" -match "*'pss_hyp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_pss/snp_pss_table.v" -match "*'pss_replace'*"
