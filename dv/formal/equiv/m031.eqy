[gold]
read_verilog -sv -nosynthesis -I gold/include snp_clk_gate_formal.sv gold/common/snp_ram_1p.v gold/common/snp_ram_1p_macro.v gold/common/snp_ram_2p.v gold/common/snp_ram_2p_macro.v gold/common/snp_fifo.v gold/snp_eq/snp_eq_out.v
prep -top snp_eq_out
flatten
memory_map
setundef -zero
async2sync

[gate]
read_verilog -sv -nosynthesis -I gate/include snp_clk_gate_formal.sv gate/common/snp_ram_1p.v gate/common/snp_ram_1p_macro.v gate/common/snp_ram_2p.v gate/common/snp_ram_2p_macro.v gate/common/snp_fifo.v gate/snp_eq/snp_eq_out.v
prep -top snp_eq_out
flatten
memory_map
setundef -zero
async2sync

[strategy sat]
use sat
depth 5
