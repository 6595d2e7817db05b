`verilator_config

// Window age is a 16-bit modular difference, so only the low counter bits are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft.v" -match "*'seq_count'*"
// The inverse stream length is counted, and the last flag is checked by the bound assertions
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft.v" -match "*'chest_ifft_last'*"
// The output stage takes the direction of each frame from its frame description
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft.v" -match "*'fft_inverse'*"
// Queue levels and flags that the scheduling rules already bound
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_sched.v" -match "*'fft_req_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_sched.v" -match "*'fft_frame_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_out.v" -match "*'out_meta_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_out.v" -match "*'out_scales_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_cp.v" -match "*'cp_full'*"
// The first stage stores 16 bits, and the halved sums drop their low bit
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_bf.v" -match "*'fft_write_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_bf.v" -match "*'fft_*_round'*"
// Unscaled stage sums stay within 21 bits by the input clamp, so the carry is dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_bf.v" -match "*'fft_sum_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_bf.v" -match "*'fft_diff_*'*"
// Small blocks use only the low sample bits, and the last bypass flag leaves with the data
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_rotate.v" -match "*'fft_sample'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_rotate.v" -match "*'fft_trivial'*"
// Lines that keep a gate per word have no row write, and the checker reads the flags
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_delay.v" -match "*'fft_commit'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_delay.v" -match "*'fft_read_advance'*"
// The derotator input queue is throttled by in_room, and the table index is the top ten phase bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_derotate.v" -match "*'rot_in_full'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_derotate.v" -match "*'rot_phase_round'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_derotate.v" -match "*'rot_sum_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_derotate.v" -match "*'rot_offset_bits'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_fft/snp_fft_sched.v" -match "*'fft_search_count'*"
