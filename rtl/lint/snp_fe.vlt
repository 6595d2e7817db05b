`verilator_config

// The buffer address is the sample index modulo the buffer depth
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe.v" -match "*'seq_smp_index'*"
// The commit is seen through the configuration inputs one cycle after the boundary sample
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe.v" -match "*'seq_smp_boundary'*"
// The table index is bits 31:22 of the rounded phase
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe.v" -match "*'fe_phase_round'*"
// Rounding drops the low 12 bits of the DC estimate
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe_dc.v" -match "*'fe_acc_round_*"
// The DC accumulator wraps at 32 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe_dc.v" -match "*'fe_step_*"
// The correction uses the coefficient shifted right by 15, which fits 16 bits after the clamp
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe_iq.v" -match "*'fe_iq_w_*_s3'*"
// The clamped coefficient fits 32 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe_iq.v" -match "*'fe_clamp_*"
// The clamped gain fits 5 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fe/snp_fe_sym.v" -match "*'fe_clamped_c3'*"
