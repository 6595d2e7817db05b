[options]
mode prove

[engines]
abc scorr -F 2; pdr

[script]
# Build the unmodified copy
read_verilog -sv -I gold/include snp_clk_gate_formal.sv gold/common/snp_fifo.v gold/snp_csr/snp_csr*.v gold/snp_seq/snp_seq_queue.v m027_pair.v
hierarchy -check -top m027_pair
proc
flatten
memory
opt_dff
techmap -map +/techmap.v t:$shiftx
setundef -zero
sim -clock clk -resetn rst_n -n 1 -w
setundef -init -zero
async2sync
rename m027_pair gold
design -stash gold

# Build the faulty copy
read_verilog -sv -I gate/include snp_clk_gate_formal.sv gate/common/snp_fifo.v gate/snp_csr/snp_csr*.v gate/snp_seq/snp_seq_queue.v m027_pair.v
hierarchy -check -top m027_pair
proc
flatten
memory
opt_dff
techmap -map +/techmap.v t:$shiftx
setundef -zero
sim -clock clk -resetn rst_n -n 1 -w
setundef -init -zero
async2sync
rename m027_pair gate
design -copy-from gold gold

# Compare the outputs from the reset state
miter -equiv -flatten -make_outputs gold gate miter
opt_merge
opt_clean
read_verilog -formal m027.sv
hierarchy -top m027
proc
flatten
setundef -zero

[files]
gold
gate
snp_clk_gate_formal.sv
m027.sv
m027_pair.v
