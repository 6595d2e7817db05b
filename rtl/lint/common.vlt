`verilator_config

// Clock gate latch, the one intended latch in the design
lint_off -rule LATCH -file "*rtl/common/snp_clk_gate.v"

// Every module includes the shared definitions and uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/include/snp_*.vh" -match "*"

// The gate enables of the written word are read by the checkers only
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/snp_ram_*p.v" -match "*'word_gate_en'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/snp_ram_*p.v" -match "*'memory_gate_en'*"

// A RAM that maps to macros has no word gate, so test_en is unread there
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/snp_ram_*p.v" -match "*'test_en'*"
