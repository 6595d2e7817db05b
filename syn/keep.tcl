# Unit hierarchy for power

# Keep every unit of the top level and the parts that the power budget names.
# Slang names each module after its instance (snp_fe$snp_top.u_fe), so the
# patterns below match instance paths and survive a change of module name.
if { $::env(DESIGN_NAME) == "snp_top" } {
  set parts {u_fft.u_sched.u_buffer u_seq.u_time u_seq.u_drx u_csr.u_apb}
  set selection [list "*\$snp_top.u_*" "*\$snp_top.u_*.*" %d "snp_clk_gate\$*" %d "snp_rst_sync\$*" %d]
  foreach part $parts {
    lappend selection "*\$snp_top.$part" %u
  }
  setattr -mod -set keep_hierarchy 1 {*}$selection

  # Name every part that has gone from the RTL
  foreach part $parts {
    if { [catch {select -assert-any "*\$snp_top.$part"}] } {
      puts "keep: no module at $part, its power is charged to its unit"
    }
  }
  select -clear
}
