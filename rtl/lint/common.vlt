`verilator_config

// Clock gate latch, the one intended latch in the design
lint_off -rule LATCH -file "*rtl/common/snp_clk_gate.v"

// Every module includes the shared definitions and uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/snp_*.vh" -match "*"
