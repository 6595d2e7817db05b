`verilator_config

// Grid read ports are common to every reader, and snp_chest does not need the overrun flag
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest.v" -match "*'grid_chest_rflag'*"

// PBCH DMRS needs only the cell identity modulo 4
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest.v" -match "*'cfg_cell_id'*"

// A PBCH read lies within the 240 SSB subcarriers, so the offset has 8 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_buf.v" -match "*'pbch_offset'*"

// Only the sign of the wrapped dispatch-order difference is compared
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_ctl.v" -match "*'job_difference'*"

// The DMRS entry queue is throttled by its full flag, so its count is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_meas.v" -match "*'entry_count'*"

// Rotation phases are taken modulo 512
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_rotate.v" -match "*'phase_product'*"

// Rounding drops the low bits, and the upper bits are zero or sign copies by range
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_rotate.v" -match "*'rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_noise.v" -match "*'neighbour_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_noise.v" -match "*'mean_rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_noise.v" -match "*'noise_rounded'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_filt.v" -match "*'noise_mean'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_taps.v" -match "*'tap_total_re'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_taps.v" -match "*'tap_total_im'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_buf.v" -match "*'noise_sum'*"

// Type 2 CDM groups take bits 2:1 of the port modulo 6
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_ifft.v" -match "*'type2_port'*"

// The stream issues against the output FIFO count, so the FIFO never fills
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_chest/snp_chest_ifft.v" -match "*'fifo_full'*"
