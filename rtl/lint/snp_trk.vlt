`verilator_config

// Time into the slot is a 16-bit modular difference, so only the low counter bits are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk.v" -match "*'seq_count'*"
// The inverse exponent is always 5, and every sum of one slot shares the job's exponent
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk.v" -match "*'fft_out_exp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk.v" -match "*'chest_trk_exp'*"
// The loops do not weight by noise
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk.v" -match "*'chest_trk_noise'*"
// The close engine takes the whole gain field, and the threshold and spare bits go elsewhere
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_close.v" -match "*'cfg_gains'*"
// Rounded products keep the bits their ranges need, and the wrap keeps 20 bits by definition
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_close.v" -match "*'mul_p_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_close.v" -match "*'wide_error'*"
// Unpacked values and mantissas stay within 33 and 11 bits for exponents up to 22
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_profile.v" -match "*'wide'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_profile.v" -match "*'prof_pack_mant'*"
// The normalized CORDIC input fits in 24 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_cordic.v" -match "*'cordic_scaled_*'*"
// X stays below 2^44, so the shift by 8 drops only sign bits of the cross difference
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_profile.v" -match "*'cross_diff'*"
// The timing error takes the ramp rounded to whole samples
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_close.v" -match "*'ramp_half'*"
// The mean of the first and last ramp drops the rounding bit
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_trk/snp_trk_close.v" -match "*'ramp_sum'*"
