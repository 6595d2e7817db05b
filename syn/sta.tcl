# Synthesis timing report

set design $::env(DESIGN)
set out_dir $::env(STA_DIR)
set path_count 3
set fail_limit 50000

# Load the placed database or the synthesized netlist
if {[info exists ::env(PLACED_DB)]} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design $::env(PLACED_DB) $::env(PLACED_SDC)
  if {[info exists ::env(SPEF_FILE)]} {
    read_spef $::env(SPEF_FILE)
  } else {
    estimate_parasitics -placement
  }
} else {
  define_corners slow fast
  foreach corner {slow fast} {
    set key "[string toupper $corner]_LIB_FILES"
    foreach lib $::env($key) {
      read_liberty -corner $corner $lib
    }
  }
  read_verilog $::env(NETLIST)
  link_design $design
  read_sdc $::env(SDC_FILE)
}

# Write the summary lines to their own file, apart from the tool log
set report [open $::env(STA_REPORT) w]
proc note {line} {
  puts $::report $line
}

# Count the cells, the buffers among them and the slowest stage of a path
proc path_line {tag path_end} {
  set start [get_property $path_end startpoint]
  set points [get_property $path_end points]
  set levels 0
  set buffers 0
  set previous 0.0
  set slowest 0.0
  set slowest_fanout 0
  set index 0
  foreach point $points {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    set is_output [expr {[get_property $pin direction] eq "output"}]
    set is_port [expr {[llength [get_ports -quiet [get_full_name $pin]]] > 0}]
    if {$is_output && !$is_port} {
      if {$index > 0} {
        incr levels
        set lib_cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
        if {[get_property $lib_cell is_buffer]} {
          incr buffers
        }
      }
      if {$arrival - $previous > $slowest} {
        set slowest [expr {$arrival - $previous}]
        set net [get_nets -quiet -of_objects $pin]
        set slowest_fanout [expr {$net eq "" ? 0 :
          [llength [get_pins -quiet -of_objects $net]] + [llength [get_ports -quiet -of_objects $net]] - 1}]
      }
    }
    set previous $arrival
    incr index
  }
  set end [get_property $path_end endpoint]
  note [format "%s %.3f %d %d %.3f %d %s %s" $tag [get_property $path_end slack] $levels \
    $buffers $slowest $slowest_fanout [get_full_name $start] [get_full_name $end]]
}

# Name a bus once, without bit indices, cell suffixes or pin
proc group_name {pin} {
  regsub -all {\[[0-9]+\]} $pin {} name
  regsub -all {\$_[A-Z0-9_]+_} $name {} name
  regsub {/[A-Z0-9_]+$} $name {} name
  return $name
}

# Report the design size
set cells {}
set area 0.0
set buffers 0
set macros 0
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_lib_cells -quiet -of_objects $cell]
  if {$lib_cell eq "NULL"} {
    continue
  }
  lappend cells $cell
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[get_property $lib_cell is_buffer]} {
    incr buffers
  }
  if {[string match RM_IHPSG13_* [get_name $lib_cell]]} {
    incr macros
  }
}
# Count registers that no clock reaches
set clock_pins [all_registers -clock_pins]
set unclocked 0
foreach pin $clock_pins {
  if {[llength [get_property $pin clocks]] == 0} {
    incr unclocked
  }
}
note "### design"
note "cells [llength $cells]"
note "buffers $buffers"
note "macros $macros"
note [format "area %.1f" $area]
note "registers [llength $clock_pins]"
note "unclocked $unclocked"

# Report worst and total slack at one corner
proc slack_lines {corner delay fail_limit} {
  set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -slack_max 0 -group_path_count $fail_limit -endpoint_path_count 1]
  set total 0.0
  foreach path_end $ends {
    set total [expr {$total + [get_property $path_end slack]}]
  }
  set worst [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst]} {
    note [format "worst slack %s %.3f" $delay [get_property [lindex $worst 0] slack]]
  } else {
    note "worst slack $delay INF"
  }
  note [format "tns %s %.3f" $delay $total]
}

# List failing endpoints, one full line for the first of each bus pair
proc failing_lines {corner delay fail_limit} {
  set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
    -slack_max 0 -group_path_count $fail_limit -endpoint_path_count 1]
  set seen [dict create]
  foreach path_end $ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set key "[group_name $start] [group_name $end]"
    if {[dict exists $seen $key]} {
      note [format "also %.3f %s %s" [get_property $path_end slack] $start $end]
    } else {
      dict set seen $key 1
      path_line fail $path_end
    }
  }
}

# Report each corner
foreach corner {slow fast} {
  note "### $corner setup"
  slack_lines $corner max $fail_limit
  note "### $corner hold"
  slack_lines $corner min $fail_limit

  note "### $corner paths"
  set ends [find_timing_paths -path_delay max -scenes $corner -sort_by_slack \
    -group_path_count $path_count -endpoint_path_count 1]
  foreach path_end [lrange $ends 0 [expr {$path_count - 1}]] {
    path_line path $path_end
  }
  set ends [find_timing_paths -path_delay min -scenes $corner -sort_by_slack \
    -group_path_count 1 -endpoint_path_count 1]
  foreach path_end [lrange $ends 0 0] {
    path_line hold $path_end
  }

  # Search again because a later search frees the earlier path ends
  note "### $corner failing"
  failing_lines $corner max $fail_limit
  note "### $corner hold failing"
  failing_lines $corner min $fail_limit

  # Keep the full reports beside the summary
  report_checks -path_delay max -scenes $corner -group_path_count $path_count \
    -fields {fanout capacitance slew} -digits 3 > $out_dir/${corner}_setup.rpt
  report_checks -path_delay min -scenes $corner -group_path_count $path_count \
    -fields {fanout capacitance slew} -digits 3 > $out_dir/${corner}_hold.rpt
}
note "### end"
close $report
