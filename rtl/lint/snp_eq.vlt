`verilator_config

// Normalizers, multipliers and shifters keep only the bits the format defines
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_solve.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_terms.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_ratio.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_pnorm.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_cnorm.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_recip.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_llr.v"

// Zero flags of normalized values that can never be zero are left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/snp_eq/snp_eq_solve.v"
lint_off -rule PINCONNECTEMPTY -file "*rtl/snp_eq/snp_eq_ratio.v"
lint_off -rule PINCONNECTEMPTY -file "*rtl/snp_eq/snp_eq_recip.v"

// Descriptor words carry fields for other units, the grid and estimate read valids are
// fixed-latency and the issue pipeline stands in for them
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_scan.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq.v" -match "*grid_eq_rvalid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq.v" -match "*chest_est_rvalid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq.v" -match "*eq_sc_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq.v" -match "*eq_meta_*"

// The skid buffer never fills because reads are issued against its count
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_eq/snp_eq_out.v" -match "*out_skid_full*"
