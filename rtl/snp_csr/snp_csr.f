+incdir+../include
-f ../common/common.f
snp_csr_shadow.v
snp_csr_meas.v
snp_csr_apb.v
snp_csr_event.v
snp_csr_regs.v
snp_csr.v
