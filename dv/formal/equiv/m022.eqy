[gold]
read_verilog -sv -I gold/include snp_clk_gate_formal.sv gold/common/snp_mul.v gold/common/snp_fifo.v gold/common/snp_sincos.v gold/snp_chest/snp_chest_*.v
prep -top snp_chest_meas
flatten
memory_map
setundef -zero
async2sync

[gate]
read_verilog -sv -I gate/include snp_clk_gate_formal.sv gate/common/snp_mul.v gate/common/snp_fifo.v gate/common/snp_sincos.v gate/snp_chest/snp_chest_*.v
prep -top snp_chest_meas
flatten
memory_map
setundef -zero
async2sync

[strategy sat]
use sat
depth 5
