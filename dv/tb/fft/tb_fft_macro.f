+define+SNP_RAM_MACRO_MODEL
-F tb_fft.f
