+incdir+../common
-F ../../../rtl/snp_eq/snp_eq.f
../common/tb_complex_pkg.sv
tb_eq_arith.sv
