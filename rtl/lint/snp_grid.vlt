`verilator_config

// The carrier phase is the product modulo 2^32
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_grid/snp_grid_write.v" -match "*'grid_theta_s3'*"
// The table index is bits 31:22 of the rounded phase
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_grid/snp_grid_write.v" -match "*'grid_theta_round'*"
// The factor is the rounded product shifted right by 15, which fits 16 bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_grid/snp_grid_write.v" -match "*'grid_f*_round'*"
// The ramp phase is the product modulo 2^32 after its shift
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_grid/snp_grid_write.v" -match "*'grid_ramp_s3'*"
