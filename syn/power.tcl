# Netlist power at the typical corner

set design $::env(DESIGN)
set out_dir $::env(POWER_DIR)

# Load the netlist
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
foreach lib $::env(TYP_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $design
read_sdc $::env(SDC_FILE)

set report [open $::env(POWER_REPORT) w]
proc note {line} {
  puts $::report $line
  flush $::report
}

source $::env(ACTIVITY_TCL)
set time_unit [sta::time_ui_sta 1.0]
set scene [sta::cmd_scene]
set slew_cap $::env(POWER_SLEW_CAP)

# Annotate the ports from the SAIF file and the driver pins that the mapping
# step matched to RTL signals. Only ports can be matched by read_saif, because
# the internal names of the dump are RTL signals and the netlist is flat.
proc annotate {} {
  read_saif -scope $::env(SAIF_SCOPE) $::env(SAIF)
  set mapped 0
  set missing 0
  foreach {name density duty} $::power_activity_pins {
    set pin [sta::find_pin $name]
    if {$pin eq "NULL"} {
      set pin [sta::find_pin [string map {[ \\[ ] \\]} $name]]
    }
    if {$pin eq "NULL"} {
      incr missing
      continue
    }
    sta::set_power_pin_activity $pin [expr {$density / $::time_unit}] $duty
    incr mapped
  }
  return [list $mapped $missing]
}

proc note_groups {label} {
  set result [sta::design_power $::scene]
  set index 0
  foreach group {total sequential combinational clock macro pad} {
    lassign [lrange $result $index [expr {$index + 3}]] internal switching leakage total
    note [format "group %s %s %.6e %.6e %.6e %.6e" $label $group $internal $switching $leakage $total]
    incr index 4
  }
}

# Give every driver pin whose slew exceeds the cap the cap as its slew.
# OpenSTA limits the toggle rate of a net by its transition time, so an
# unbuffered net with thousands of loads, whose slew runs to tens of
# nanoseconds, would otherwise lose most of its activity, a gated clock
# included, and its loads would take internal power far outside the tables.
proc cap_slews {} {
  set capped {}
  foreach pin [get_pins -quiet -filter "direction == output" *] {
    if {[get_property $pin slew_max] > $::slew_cap} {
      lappend capped $pin
    }
  }
  if {[llength $capped] > 0} {
    set_assigned_transition $::slew_cap $capped
  }
  return [llength $capped]
}

proc buffer_cells {} {
  return [get_cells -quiet -filter "ref_name =~ sg13g2_buf_*" *]
}

# Measure the netlist as synthesized
note "slew_capped synth [cap_slews]"
lassign [annotate] mapped missing
report_activity_annotation > $out_dir/annotation_saif.txt
note "synth_mapped_pins $mapped $missing"
note_groups synth
set buffer_power 0.0
set buffer_count 0
foreach cell [buffer_cells] {
  set buffer_power [expr {$buffer_power + [lindex [sta::instance_power $cell $scene] 3]}]
  incr buffer_count
}
note [format "synth_buffers %d %.6e" $buffer_count $buffer_power]
puts "power: $buffer_count synthesis buffers take [format %.3f [expr {$buffer_power * 1e3}]] mW"

# Remove the synthesis buffers as the flow does at floorplan. Each buffer's
# output net is merged into its input net, so the driver of the input net
# drives every load of the buffer tree.
set cells_before [llength [get_cells *]]
set nets_before [llength [get_nets *]]
remove_buffers
set cells_after [llength [get_cells *]]
set nets_after [llength [get_nets *]]
set kept [llength [buffer_cells]]
note "removed [expr {$cells_before - $cells_after}] $cells_before $cells_after $nets_before $nets_after $kept"
puts "power: removed [expr {$cells_before - $cells_after}] buffers, $kept kept, nets $nets_before to $nets_after"

# Measure again with the activity set on the surviving pins
note "slew_capped final [cap_slews]"
lassign [annotate] mapped missing
report_activity_annotation > $out_dir/annotation.txt
report_activity_annotation -report_unannotated > $out_dir/unannotated.txt
note "mapped_pins_set $mapped"
note "mapped_pins_missing $missing"
note_groups final
report_power -digits 4 > $out_dir/power.rpt

# Clock nets with their sinks, for the clock-tree estimate
set clock_nets {}
foreach pin [all_registers -clock_pins] {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq ""} {
    continue
  }
  set name [get_full_name $net]
  set key "[get_property [get_cells -of_objects $pin] ref_name] [get_property $pin lib_pin_name]"
  if {![dict exists $clock_nets $name]} {
    set clock_net($name) $net
  }
  dict update clock_nets $name sinks {
    dict incr sinks $key
  }
}
set clock_file [open $out_dir/clock_nets.txt w]
dict for {name sinks} $clock_nets {
  set net $clock_net($name)
  set driver "none none"
  set activity "0 0"
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set driver "[get_full_name $pin] [get_property [get_cells -of_objects $pin] ref_name]"
    set activity [get_property $pin activity]
  }
  foreach port [get_ports -quiet -of_objects $net] {
    set driver "[get_full_name $port] port"
    set activity [get_property $port activity]
  }
  puts $clock_file "net $name $driver [lrange $activity 0 1]"
  dict for {key count} $sinks {
    puts $clock_file "sink $key $count"
  }
}
close $clock_file
note "clock_nets [dict size $clock_nets]"

# Power of every instance, with the clock and output activity of registers
set instance_file [open $out_dir/instances.txt w]
set registers 0
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  lassign [sta::instance_power $cell $scene] internal switching leakage total
  set line [format "%s %s %.4e %.4e %.4e %.4e" [get_full_name $cell] $ref $internal $switching \
    $leakage $total]
  if {[string match {sg13g2_df*} $ref] || [string match {sg13g2_sdf*} $ref]} {
    incr registers
    set clock 0.0
    set output 0.0
    foreach pin [get_pins -of_objects $cell] {
      switch [get_property $pin lib_pin_name] {
        CLK {set clock [lindex [get_property $pin activity] 0]}
        Q {set output [lindex [get_property $pin activity] 0]}
      }
    }
    append line [format " %.4e %.4e" $clock $output]
  }
  puts $instance_file $line
}
close $instance_file
note "registers $registers"
note "done"
close $report
