# Sign-off figures of the routed block

set report_file $::env(REPORTS_DIR)/signoff.txt
set channel [open $report_file w]
set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]

# Record the slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $channel [format "slack %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

# Record each clock and its period
foreach clock [all_clocks] {
  puts $channel [format "clock %s period %.2f" [get_name $clock] [get_property $clock period]]
}

# Check that the reset release is timed at each corner
set reset_outputs [get_pins -quiet {u_reset_sync.u_sync.stage_q*/Q*} -filter "direction == output"]
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set paths [find_timing_paths -through $reset_outputs -path_delay $side -corner $corner]
    if {[llength $paths] == 0} {
      puts $channel [format "reset %s %s untimed" $corner $check]
    } else {
      set worst [get_property [lindex $paths 0] slack]
      puts $channel [format "reset %s %s worst %.2f" $corner $check $worst]
    }
  }
}

# Check that every port but the clock has both a min and a max delay
set port_report $::env(REPORTS_DIR)/signoff_ports.txt
check_setup -verbose -no_input_delay -no_output_delay > $port_report
set listed 0
set warnings 0
set channel_ports [open $port_report]
foreach line [split [read $channel_ports] "\n"] {
  if {[string trim $line] eq ""} {
    continue
  } elseif {[string is space [string index $line 0]]} {
    incr listed
  } else {
    incr warnings
  }
}
close $channel_ports
puts $channel [format "ports without delays %d warnings %d" $listed $warnings]

# Count the cells and their area, leaving out fillers and taps
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($units * $units)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_width [expr {double([$die xMax] - [$die xMin]) / $units}]
set die_height [expr {double([$die yMax] - [$die yMin]) / $units}]
puts $channel [format "cells %d macros %d" $cells $macros]
puts $channel [format "area cells %.1f macros %.1f die %.1f by %.1f" $cell_area $macro_area $die_width $die_height]

# Count the signal nets that have pins to join but no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel [format "nets %d unrouted %d" $nets $unrouted]
close $channel
puts "sign-off figures in $report_file"
