`verilator_config

// Completions are counted per bank, the symbol is carried for the checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq.v" -match "*fft_done_sym*"

// The request FIFO is sized so that it cannot fill, so its count is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq_request.v" -match "*seq_req_count*"

// The DRX hold of snp_fe covers the drain, so the drain flag is carried for the checkers and tests
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq.v" -match "*'seq_drx_drain'*"

// The candidate locks are read by the bound checkers and the unit testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq.v" -match "*'seq_cand_lock'*"
// The window ramp keeps the accumulator rounded to 16 fractional bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq_track.v" -match "*'seq_acc_half'*"
