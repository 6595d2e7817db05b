[options]
mode prove

[engines]
abc scorr -F 2; pdr

[script]
# Build the unmodified copy
read_verilog -sv -I gold/include snp_clk_gate_formal.sv gold/common/snp_mul.v gold/snp_rs/snp_rs_gold*.v
hierarchy -check -top snp_rs_gold
proc
flatten
memory
opt_dff
techmap -map +/techmap.v t:$shiftx
setundef -zero
sim -clock clk -resetn rst_n -n 1 -w
async2sync
rename snp_rs_gold gold
design -stash gold

# Build the faulty copy
read_verilog -sv -I gate/include snp_clk_gate_formal.sv gate/common/snp_mul.v gate/snp_rs/snp_rs_gold*.v
hierarchy -check -top snp_rs_gold
proc
flatten
memory
opt_dff
techmap -map +/techmap.v t:$shiftx
setundef -zero
sim -clock clk -resetn rst_n -n 1 -w
async2sync
rename snp_rs_gold gate
design -copy-from gold gold

# Compare the outputs from the reset state
miter -equiv -flatten -make_outputs gold gate miter
opt_merge
opt_clean
read_verilog -formal m018.sv
hierarchy -top m018
proc
flatten
setundef -zero

[files]
gold
gate
m018.sv
snp_clk_gate_formal.sv
