# Netlist power at the typical corner

set design $::env(DESIGN)
set out_dir $::env(POWER_DIR)

# Load the netlist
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

# Read the port activity. Only ports can be matched by name, because the
# internal names of the dump are RTL signals and the flat netlist has no
# hierarchical pins.
read_saif -scope $::env(SAIF_SCOPE) $::env(SAIF)
report_activity_annotation > $out_dir/annotation_saif.txt

# Annotate the driver pins that the mapping step matched to RTL signals
source $::env(ACTIVITY_TCL)
set time_unit [sta::time_ui_sta 1.0]
set mapped 0
set missing 0
foreach {name density duty} $power_activity_pins {
  set pin [sta::find_pin $name]
  if {$pin eq "NULL"} {
    set pin [sta::find_pin [string map {[ \\[ ] \\]} $name]]
  }
  if {$pin eq "NULL"} {
    incr missing
    if {$missing <= 20} {
      puts "power: no pin $name"
    }
    continue
  }
  sta::set_power_pin_activity $pin [expr {$density / $time_unit}] $duty
  incr mapped
}
note "mapped_pins_set $mapped"
note "mapped_pins_missing $missing"
report_activity_annotation > $out_dir/annotation.txt
report_activity_annotation -report_unannotated > $out_dir/unannotated.txt

# Design power by group
set scene [sta::cmd_scene]
set result [sta::design_power $scene]
set groups {total sequential combinational clock macro pad}
set index 0
foreach group $groups {
  lassign [lrange $result $index [expr {$index + 3}]] internal switching leakage total
  note [format "group %s %.6e %.6e %.6e %.6e" $group $internal $switching $leakage $total]
  incr index 4
}
report_power -digits 4 > $out_dir/power.rpt

# Registers and macros by unit, from their hierarchical instance names
set register_patterns {sg13g2_df* sg13g2_sdf* sg13g2_dlh* sg13g2_dll*}
set kinds {}
foreach pattern $register_patterns {
  lappend kinds sequential [get_cells -quiet -filter "ref_name =~ $pattern" *]
}
lappend kinds macro [get_cells -quiet -filter "ref_name =~ RM_IHPSG13*" *]
set registers 0
foreach {kind cells} $kinds {
  foreach cell $cells {
    set name [get_full_name $cell]
    set unit [lindex [split $name .] 0]
    if {$unit eq $name} {
      set unit top
    }
    lassign [sta::instance_power $cell $scene] internal switching leakage total
    set key "$kind,$unit"
    if {![info exists unit_power($key)]} {
      set unit_power($key) 0.0
      set unit_count($key) 0
    }
    set unit_power($key) [expr {$unit_power($key) + $total}]
    incr unit_count($key)
    if {$kind eq "sequential"} {
      incr registers
    }
  }
}
foreach key [lsort [array names unit_power]] {
  lassign [split $key ,] kind unit
  note [format "unit %s %s %d %.6e" $kind $unit $unit_count($key) $unit_power($key)]
}
# Buffers that synthesis inserts and the flow removes at floorplan
set buffer_power 0.0
set buffer_count 0
foreach cell [get_cells -quiet -filter "ref_name =~ sg13g2_buf_*" *] {
  set buffer_power [expr {$buffer_power + [lindex [sta::instance_power $cell $scene] 3]}]
  incr buffer_count
}
note [format "buffers %d %.6e" $buffer_count $buffer_power]
note "registers $registers"
note "done"
close $report
