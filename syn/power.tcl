# Netlist power at the typical corner

set out_dir $::env(POWER_DIR)

# Load the netlist
foreach lef [concat $::env(TECH_LEF) $::env(SC_LEF) $::env(ADDITIONAL_LEFS)] {
  read_lef $lef
}
foreach lib $::env(TYP_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN)
read_sdc $::env(SDC_FILE)

# Make the clock of a unit netlist virtual. Its clock port is a gated clock in
# the top level, and OpenSTA would give a clock source the full clock rate
# rather than the simulated one.
if {$::env(DESIGN) ne "snp_top"} {
  set period [get_property [get_clocks clk] period]
  delete_clock [get_clocks clk]
  create_clock -name clk -period $period
}
set scene [sta::cmd_scene]
set from_netlist [expr {$::env(POWER_MODE) eq "netlist"}]

set summary [open $out_dir/power.txt w]

# Read the simulated activity of the RTL signals, by dotted name
puts "power: reading [file tail $::env(ACTIVITY)]"
set handle [open $::env(ACTIVITY)]
while {[gets $handle line] >= 0} {
  set activity([lindex $line 0]) [lrange $line 1 2]
}
close $handle
set time_unit [sta::time_ui_sta 1.0]
proc key_of {name} {
  return [string map {/ . \\ {}} $name]
}
proc annotate {pin density duty} {
  sta::set_power_pin_activity $pin [expr {$density / $::time_unit}] $duty
}

# Find the driver behind the synthesis buffers of every named net. Removing a
# buffer keeps the net on its input, so a named net driven through buffers
# (the output of a clock gate, say) would lose its name and its activity.
proc is_buffer {cell} {
  return [string match sg13g2_buf_* [get_property $cell ref_name]]
}
set buffered {}
foreach net [expr {$from_netlist ? {} : [get_nets *]}] {
  set key [key_of [get_full_name $net]]
  if {![info exists activity($key)]} {
    continue
  }
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set cell [get_cells -of_objects $pin]
    if {![is_buffer $cell]} {
      continue
    }
    # Walk back through the chain of buffers to the first other driver
    while {[is_buffer $cell]} {
      set input [get_pins -of_objects $cell -filter "direction == input"]
      set driver [get_pins -quiet -of_objects [get_nets -of_objects $input] -filter "direction == output"]
      if {[llength $driver] != 1} {
        set cell {}
        break
      }
      set cell [get_cells -of_objects $driver]
    }
    if {$cell ne ""} {
      lappend buffered [get_full_name $driver] $key
    }
  }
}

# Remove the synthesis buffers, as the layout flow does at floorplan
set cells_before [llength [get_cells *]]
remove_buffers
set cells_after [llength [get_cells *]]
puts $summary "buffers_removed [expr {$cells_before - $cells_after}] $cells_before $cells_after"
puts "power: removed [expr {$cells_before - $cells_after}] buffers, $cells_after cells left"

# Give each driver found behind removed buffers the activity of its named net
set drivers_matched 0
foreach {driver key} $buffered {
  set pin [get_pins -quiet $driver]
  if {$pin ne ""} {
    annotate $pin {*}$activity($key)
    incr drivers_matched
  }
}
puts $summary "buffered_drivers $drivers_matched [expr {[llength $buffered] / 2}]"
puts "power: $drivers_matched drivers behind removed buffers take the activity of their named nets"

# Cap the slew of unbuffered nets. OpenSTA limits the toggle rate of a net by
# its transition time, so a net with thousands of loads and a slew of tens of
# nanoseconds would lose its activity, a gated clock included.
set capped {}
foreach pin [get_pins -quiet -filter "direction == output" *] {
  if {[get_property $pin slew_max] > $::env(POWER_SLEW_CAP)} {
    lappend capped $pin
  }
}
if {[llength $capped] > 0} {
  set_assigned_transition $::env(POWER_SLEW_CAP) $capped
}
puts $summary "slew_capped [llength $capped]"

# Annotate the ports, and hold the tie cells at their values. OpenSTA would
# give a tie cell output the default activity, which every macro BIST pin
# would then charge.
read_saif -scope $::env(SAIF_SCOPE) $::env(PORTS_SAIF)
foreach {cell value} {sg13g2_tielo 0 sg13g2_tiehi 1} {
  foreach pin [get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name == $cell" *]] {
    sta::set_power_pin_activity $pin 0.0 $value
  }
}


# Give each net that carries an RTL name the simulated activity on its
# driver. A netlist simulation names every net, so a driven net without a
# value there is counted as missing.
set nets_matched 0
set nets_total 0
set nets_missing 0
foreach net [get_nets *] {
  incr nets_total
  set key [key_of [get_full_name $net]]
  set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
  if {![info exists activity($key)]} {
    if {$from_netlist && [llength $drivers] > 0} {
      if {$nets_missing < 10} {
        puts "power: no simulated value for net $key"
      }
      incr nets_missing
    }
    continue
  }
  foreach pin $drivers {
    annotate $pin {*}$activity($key)
  }
  incr nets_matched
}
puts $summary "nets $nets_matched $nets_total $nets_missing"
puts "power: $nets_matched of $nets_total nets matched to simulated signals, $nets_missing driven nets without one"

# Annotate the macro pins from the ports of the macro model that the
# simulation ran in the same place. A_REN is the inverse of the write enable.
array set macro_port {
  A_CLK clk A_MEN en A_WEN we A_REN we A_ADDR addr A_DIN wdata A_BM wmask A_DOUT rdata
}
array set macro_2p_port {
  A_CLK clk A_MEN wr_en A_ADDR wr_addr A_DIN wr_data A_BM wr_mask
  B_CLK clk B_MEN rd_en B_ADDR rd_addr B_DOUT rd_data
}
set macro_pins 0
set macro_missing 0
foreach cell [expr {$from_netlist ? {} : [get_cells -quiet -filter "ref_name =~ RM_IHPSG13_*" *]}] {
  set scope [join [lrange [split [key_of [get_full_name $cell]] .] 0 end-2] .]
  set two_port [string match RM_IHPSG13_2P_* [get_property $cell ref_name]]
  foreach pin [get_pins -of_objects $cell] {
    regexp {^([A-Z_]+)(\[\d+\])?$} [get_property $pin lib_pin_name] -> base bit
    if {$two_port && [info exists macro_2p_port($base)]} {
      set port $macro_2p_port($base)
    } elseif {!$two_port && [info exists macro_port($base)]} {
      set port $macro_port($base)
    } else {
      continue
    }
    set key $scope.$port$bit
    if {![info exists activity($key)]} {
      incr macro_missing
      continue
    }
    lassign $activity($key) density duty
    if {$base eq "A_REN"} {
      set duty [expr {1.0 - $duty}]
    }
    annotate $pin $density $duty
    incr macro_pins
  }
}
puts $summary "macro_pins $macro_pins $macro_missing"
puts "power: $macro_pins macro pins annotated, $macro_missing without a simulated port"
array unset activity

# Report the design
report_power -digits 4 > $out_dir/report_power.txt
report_activity_annotation > $out_dir/annotation.txt
set result [sta::design_power $scene]
puts $summary "design [lrange $result 0 3]"

set period [expr {[get_property [get_clocks clk] period] * $time_unit}]

# List the clock nets with their sinks and open share, for the clock-tree estimate
foreach pin [all_registers -clock_pins] {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq ""} {
    continue
  }
  set name [get_full_name $net]
  set lib_pin [get_property [get_cells -of_objects $pin] ref_name]/[get_property $pin lib_pin_name]
  if {![info exists pin_capacitance($lib_pin)]} {
    set pin_capacitance($lib_pin) [get_property [get_lib_pins $lib_pin] capacitance]
  }
  set capacitance $pin_capacitance($lib_pin)
  if {![info exists clock_net($name)]} {
    set clock_net($name) [list 0 0.0 [expr {[lindex [get_property $pin activity] 0] * $period / 2.0}]]
    set clock_net_object($name) $net
  }
  lassign $clock_net($name) sinks load edges
  set clock_net($name) [list [incr sinks] [expr {$load + $capacitance}] $edges]
}
foreach name [lsort [array names clock_net]] {
  puts $summary "clock_net $name $clock_net($name)"
  foreach pin [get_pins -quiet -of_objects $clock_net_object($name) -filter "direction == output"] {
    set clock_driver([get_full_name [get_cells -of_objects $pin]]) 1
  }
}

# Sum the power, registers and clocked register bits of every part of the
# hierarchy. A cell's part is its name up to the last divider, and the cells
# that drive clock nets form a part of their own.
set area 0.0
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set part [string range $name 0 [expr {[string last / $name] - 1}]]
  if {[info exists clock_driver($name)]} {
    set part @clock
  }
  set ref [get_property $cell ref_name]
  if {![info exists cell_area($ref)]} {
    set cell_area($ref) [get_property [get_lib_cells $ref] area]
  }
  set area [expr {$area + $cell_area($ref)}]
  if {![info exists part_power($part)]} {
    set part_power($part) {0 0 0 0 0 0 0 0}
  }
  lassign $part_power($part) cells registers bits macros internal switching leakage total
  lassign [sta::instance_power $cell $scene] cell_internal cell_switching cell_leakage cell_total
  incr cells
  if {[string match sg13g2_*df* $ref]} {
    incr registers
    set clock [get_pins -of_objects $cell -filter "lib_pin_name == CLK"]
    set bits [expr {$bits + [lindex [get_property $clock activity] 0] * $period / 2.0}]
  } elseif {[string match RM_* $ref]} {
    incr macros
  }
  set part_power($part) [list $cells $registers $bits $macros \
    [expr {$internal + $cell_internal}] [expr {$switching + $cell_switching}] \
    [expr {$leakage + $cell_leakage}] [expr {$total + $cell_total}]]
}
foreach part [lsort [array names part_power]] {
  puts $summary "part [expr {$part eq {} ? {.} : $part}] $part_power($part)"
}

puts $summary "area $area"
puts $summary "done"
close $summary
