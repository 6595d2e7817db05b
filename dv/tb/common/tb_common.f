+incdir+.
-F ../../../rtl/common/common.f
tb_common_pkg.sv
tb_common_macro_probe.sv
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
tb_common_mul.sv
tb_common_fifo.sv
tb_common_ram_1p.sv
tb_common_ram_2p.sv
tb_common_ram_shapes.sv
tb_common_clk_gate.sv
tb_common_rst_sync.sv
tb_common.sv
