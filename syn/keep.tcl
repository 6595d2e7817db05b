# Unit hierarchy for power

# Keep every unit of the top level and the parts that the power budget names.
# Slang names each module after its instance (snp_fe$snp_top.u_fe), so the
# modules are found by instance path and survive a change of module name.
if { $::env(DESIGN_NAME) == "snp_top" } {
  set parts {u_fft.u_sched.u_buffer_low u_fft.u_sched.u_buffer_high u_seq.u_time u_seq.u_drx
    u_csr.u_apb}
  set listing $::env(RESULTS_DIR)/modules.txt
  tee -q -o $listing select -list-mod *
  set handle [open $listing]
  set modules [split [string trim [read $handle]] "\n"]
  close $handle

  # Select the units, without the top-level clock gates and reset synchronizer
  set keep {}
  foreach module $modules {
    lassign [split $module $] type path
    set instance [string range $path [string length snp_top.] end]
    if {[string match snp_top.u_* $path] && [string first . $instance] < 0 &&
        $type ni {snp_clk_gate snp_rst_sync}} {
      lappend keep $module
    }
  }

  # Add the parts, and name every part that has gone from the RTL
  foreach part $parts {
    set module [lsearch -inline -glob $modules "*\$snp_top.$part"]
    if {$module eq ""} {
      puts "keep: no module at $part, so its cells count to its unit"
    } else {
      lappend keep $module
    }
  }
  foreach module $keep {
    setattr -mod -set keep_hierarchy 1 $module
  }
  puts "keep: [llength $keep] modules kept"
}
