-F ../../../rtl/snp_fft/snp_fft.f
../../sva/snp_common_sva.sv
../../sva/snp_common_bind.sv
../../sva/snp_fft_sva.sv
../../sva/snp_fft_bind.sv
tb_fft.sv
