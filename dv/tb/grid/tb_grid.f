+incdir+../common
-F ../../../rtl/snp_grid/snp_grid.f
+incdir+../../model
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_grid_sva.sv
../../sva/snp_grid_bind.sv
../../formal/snp_grid_read_gate_sva.sv
../../formal/snp_grid_read_gate_bind.sv
../common/tb_slot_pkg.sv
tb_grid.sv
