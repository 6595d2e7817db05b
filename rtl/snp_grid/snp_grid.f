+incdir+../include
-f ../common/common.f
snp_grid_ramp.v
snp_grid_write.v
snp_grid_read.v
snp_grid.v
