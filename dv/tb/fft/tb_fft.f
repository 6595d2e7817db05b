+incdir+../common
-F ../../../rtl/snp_fft/snp_fft.f
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_fft_sva.sv
../../sva/snp_fft_bind.sv
../common/tb_slot_pkg.sv
tb_fft.sv
