`verilator_config

// Overrun symbols still carry zero REs, which the detection handles like noise
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss.v" -match "*grid_sss_rflag*"

// The DMRS field keeps the metric divided by 64
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_ctl.v" -match "*sss_dmrs_metric*"

// Only the head job's four written flags, N_ID1 and N_ID2 are kept of the wider values
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_ctl.v" -match "*sss_head_symbols*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_ctl.v" -match "*sss_third_product*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_ctl.v" -match "*sss_cell_id2*"

// The rounded products fit the bits that are kept
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_meas.v" -match "*_wide'*"

// The item waits for the wrap decision, which follows the DMRS end, and the record takes its CFO
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss.v" -match "*'sss_dmrs_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss.v" -match "*'sss_meas_cfo'*"
// The coarse CFO keeps the rounded integer part of the scaled phase
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_wrap.v" -match "*'coarse_round'*"

// The burst term drops the five bits below the rounding, and 3/8 drops three
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_corr.v" -match "*'sss_corr_round_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_corr.v" -match "*'sss_corr_smaller_3'*"
// The PBCH store words keep four spare bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_pbch.v" -match "*'sss_word_rdata'*"

// The rotation phase is k A modulo 512
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_sss/snp_sss_rotate.v" -match "*'sss_rot_phase_product'*"
