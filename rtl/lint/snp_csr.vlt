`verilator_config

// Address bits 1:0 and the protection type are ignored by the register file
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_csr/snp_csr.v" -match "*apb_paddr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_csr/snp_csr.v" -match "*apb_pprot*"

// Active copies are full words, and only the defined fields leave the register file
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_csr/snp_csr.v" -match "*csr_*_active*"

// The event FIFO keeps one spare entry, so its full flag is never needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_csr/snp_csr_event.v" -match "*csr_event_full*"

// The push and event flags stay at this level for the bound checkers and coverage
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_csr/snp_csr.v" -match "*'csr_push_first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_csr/snp_csr.v" -match "*'csr_event_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/snp_csr/snp_csr.v" -match "*'csr_event_push'*"
