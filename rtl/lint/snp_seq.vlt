`verilator_config

// Completions are counted per bank, the symbol is carried for the checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq.v" -match "*fft_done_sym*"

// The request FIFO is sized so that it cannot fill, so its count is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq_request.v" -match "*seq_req_count*"

// The SSB shift is the rounded CFO difference in whole subcarriers, bits 16:12
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq_search.v" -match "*'seq_cfo_left'*"

// The DRX hold of snp_fe covers the drain, so the drain flag is carried for the checkers and tests
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq.v" -match "*'seq_drx_drain'*"

// The overlap of a new window is read by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq_search.v" -match "*'seq_new_overlap'*"
// The window ramp keeps the accumulator rounded to 16 fractional bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_seq/snp_seq_track.v" -match "*'seq_acc_half'*"
