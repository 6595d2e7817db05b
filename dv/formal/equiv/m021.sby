[options]
mode prove

[engines]
abc &get -n; &scorr -F 2; &put; pdr

[script]
# Build the unmodified copy
read_verilog -I gold/include gold/common/snp_mul.v gold/common/snp_fifo.v gold/common/snp_sincos.v gold/snp_chest/snp_chest_*.v m021_view.v
hierarchy -check -top m021_view
proc
flatten
memory
opt_dff
techmap -map +/techmap.v t:$shiftx
setundef -zero
sim -clock clk -resetn rst_n -n 1 -w
setundef -init -zero
async2sync
rename m021_view gold
design -stash gold

# Build the faulty copy
read_verilog -I gate/include gate/common/snp_mul.v gate/common/snp_fifo.v gate/common/snp_sincos.v gate/snp_chest/snp_chest_*.v m021_view.v
hierarchy -check -top m021_view
proc
flatten
memory
opt_dff
techmap -map +/techmap.v t:$shiftx
setundef -zero
sim -clock clk -resetn rst_n -n 1 -w
setundef -init -zero
async2sync
rename m021_view gate
design -copy-from gold gold

# Compare the outputs from the reset state
miter -equiv -flatten -make_outputs gold gate miter
opt_merge
opt_clean
read_verilog -formal m021.sv
hierarchy -top m021
proc
flatten
setundef -zero

[files]
gold
gate
m021.sv
m021_view.v
