-F ../../../rtl/snp_eq/snp_eq.f
tb_eq_arith.sv
