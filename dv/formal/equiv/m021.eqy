[gold]
read_verilog -nosynthesis -I gold/include gold/common/snp_mul.v gold/common/snp_fifo.v gold/common/snp_sincos.v gold/snp_chest/snp_chest_*.v m021_view.v
prep -top m021_view
flatten
memory_map
setundef -zero
async2sync

[gate]
read_verilog -nosynthesis -I gate/include gate/common/snp_mul.v gate/common/snp_fifo.v gate/common/snp_sincos.v gate/snp_chest/snp_chest_*.v m021_view.v
prep -top m021_view
flatten
memory_map
setundef -zero
async2sync

# Keep the payload and its strobe in one partition, so the strobe's cone decides when the payload is read
[match m021_view]
gold-nomatch chest_est_last_user
gate-nomatch chest_est_last_user
gold-nomatch u_filt.chest_est_last_user
gate-nomatch u_filt.chest_est_last_user
gold-nomatch chest_est_done
gate-nomatch chest_est_done
gold-nomatch u_filt.chest_est_done
gate-nomatch u_filt.chest_est_done

[strategy sat]
use sat
depth 5
