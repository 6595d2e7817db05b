+define+SNP_RAM_MACRO_MODEL
-F tb_common.f
