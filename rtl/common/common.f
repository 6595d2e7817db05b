+incdir+../include
snp_clk_gate.v
snp_rst_sync.v
snp_mul.v
snp_sincos.v
snp_ram_1p_macro.v
snp_ram_1p.v
snp_ram_2p_macro.v
snp_ram_2p.v
snp_fifo.v
