+incdir+../common
-F ../../../rtl/snp_trk/snp_trk.f
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_trk_sva.sv
../../sva/snp_trk_bind.sv
../../formal/snp_trk_gate_sva.sv
../../formal/snp_trk_formal_bind.sv
../common/tb_slot_pkg.sv
tb_trk.sv
