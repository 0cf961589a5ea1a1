# Macro rows with pins between M5 tracks

# Narrowest channel and shortest piece of row, in um
set macro_channel_min 8.0
set row_piece_min 14.0

# Keep the backs of a pair at least this far apart. The obstructions cover M1 to M4 up to the macro
# edge, and wide shapes on M4 need 0.072 um, so abutting backs that miss by a few nm fail spacing.
set pair_gap_min 0.1

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]

# Read the track grids of the pin layer and the layer above
proc track_pattern {layer_name axis} {
  set grid [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $layer_name]]
  if {$grid eq "NULL"} {
    error "macro rows: no tracks on $layer_name"
  }
  set coordinates [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  if {[llength $coordinates] < 2} {
    error "macro rows: too few $axis tracks on $layer_name"
  }
  set origin [lindex $coordinates 0]
  set step [expr {[lindex $coordinates 1] - $origin}]
  return [list [expr {$origin % $step}] $step]
}
lassign [track_pattern M5 x] m5_origin m5_step
lassign [track_pattern M4 y] m4_origin m4_step
puts "macro rows: M5 tracks at x = $m5_origin + n * $m5_step, M4 tracks at y = $m4_origin + n * $m4_step (dbu)"

# Take the row height for the vertical grid of the macro rows
proc gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set y_step [expr {$row_height * $m4_step / [gcd $row_height $m4_step]}]

# Read the pin column of each macro master from its signal pins
proc pin_column {master} {
  set low ""
  set high ""
  set centres {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] ne "M4"} {
          error "macro rows: [$master getName] pin [$mterm getName] is not on M4"
        }
        if {$low eq "" || [$box xMin] < $low} {
          set low [$box xMin]
        }
        if {$high eq "" || [$box xMax] > $high} {
          set high [$box xMax]
        }
        lappend centres [expr {([$box yMin] + [$box yMax]) / 2}]
      }
    }
  }
  if {$low eq "" || $high - $low >= [$master getWidth] / 2} {
    error "macro rows: [$master getName] has no pin column on one edge"
  }
  return [list $low $high $centres]
}

# Sort instance names by their numeric indexes
proc index_key {name} {
  set key {}
  foreach number [regexp -all -inline {\d+} $name] {
    lappend key [format %06d $number]
  }
  return "[join $key .] $name"
}

proc by_index {a b} {
  return [string compare [index_key $a] [index_key $b]]
}

# Collect the macros by master
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend groups [$master getName] [$inst getName]
  }
}
foreach master_name [dict keys $groups] {
  dict set groups $master_name [lsort -command by_index [dict get $groups $master_name]]
  puts "macro rows: [llength [dict get $groups $master_name]] of $master_name"
}

# Find the offset that puts a pin column midway between two M5 tracks. Where a track crosses the
# pins, the router drops V4 vias straight onto them beside the ends of the macro's own M4 power
# stripes, and the earlier layouts did not route clean at those macros.
proc track_offset {x pin_low pin_high} {
  global m5_origin m5_step
  set centre [expr {$x + ($pin_low + $pin_high) / 2}]
  set target [expr {$m5_origin + $m5_step / 2}]
  return [expr {(($target - $centre) % $m5_step + $m5_step) % $m5_step}]
}

# Find the offset that puts the pins on M4 tracks
proc row_offset {y centres} {
  global m4_origin m4_step
  set offsets {}
  foreach centre $centres {
    lappend offsets [expr {(($m4_origin - $y - $centre) % $m4_step + $m4_step) % $m4_step}]
  }
  if {[llength [lsort -unique $offsets]] != 1} {
    error "macro rows: pins are not on one M4 track pitch"
  }
  return [lindex $offsets 0]
}

# Lay one row of back-to-back pairs. Every macro has its pins on M4 along its left edge, so the
# second of a pair is mirrored and each pin edge faces a channel.
set placements {}
set widest_channel 0
proc lay_row {masters y left right} {
  global units macro_channel_min pair_gap_min groups placements widest_channel
  set units_list {}
  set width_sum 0
  foreach master_name $masters {
    set master [[ord::get_db] findMaster $master_name]
    set names [dict get $groups $master_name]
    for {set index 0} {$index < [llength $names]} {incr index 2} {
      set pair [lrange $names $index [expr {$index + 1}]]
      lappend units_list [list $master_name $pair]
      incr width_sum [expr {[llength $pair] * [$master getWidth]}]
    }
  }
  set channel [expr {($right - $left - $width_sum) / ([llength $units_list] + 1)}]
  if {$channel < $macro_channel_min * $units} {
    error "macro rows: channels of [expr {double($channel) / $units}] um are too narrow for $masters"
  }
  set row_width [expr {$width_sum + $channel * ([llength $units_list] + 1)}]
  set x [expr {$left + ($right - $left - $row_width) / 2 + $channel}]
  set top $y
  foreach unit $units_list {
    lassign $unit master_name pair
    set master [[ord::get_db] findMaster $master_name]
    lassign [pin_column $master] pin_low pin_high centres
    set width [$master getWidth]
    set y_offset [row_offset $y $centres]

    # Pins of the first macro face left, and those of the second are mirrored to face right
    set left_x [expr {$x + [track_offset $x $pin_low $pin_high]}]
    lappend placements [list [lindex $pair 0] $left_x [expr {$y + $y_offset}] R0]
    set x [expr {$left_x + $width}]
    if {[llength $pair] == 2} {
      incr x [expr {int(ceil($pair_gap_min * $units))}]
      set mirrored_low [expr {$width - $pin_high}]
      set mirrored_high [expr {$width - $pin_low}]
      set right_x [expr {$x + [track_offset $x $mirrored_low $mirrored_high]}]
      lappend placements [list [lindex $pair 1] $right_x [expr {$y + $y_offset}] MY]
      set x [expr {$right_x + $width}]
    }
    set top [expr {max($top, $y + $y_offset + [$master getHeight])}]
    incr x $channel
  }
  set widest_channel [expr {max($widest_channel, $channel)}]
  puts [format "macro rows: %s in a row at y %.3f um, channels %.2f um" [join $masters ", "] \
    [expr {double($y) / $units}] [expr {double($channel) / $units}]]
  return $top
}

# Snap a height to the grid of both rows and M4 tracks
proc snap_up {y} {
  global y_step
  return [expr {(($y + $y_step - 1) / $y_step) * $y_step}]
}

proc snap_down {y} {
  global y_step
  return [expr {($y / $y_step) * $y_step}]
}

set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set core_bottom [snap_up [$core yMin]]
set core_top [$core yMax]

# Split the buffer RAMs, data and check-bit macros alike, between the bottom and the top edge of the core
set rams {}
set register_files {}
foreach master_name [dict keys $groups] {
  if {[string match fakeram* $master_name]} {
    lappend rams $master_name
  } else {
    lappend register_files $master_name
  }
}
set top_groups [dict create]
set tallest_ram 0
foreach master_name $rams {
  set names [dict get $groups $master_name]
  set tallest_ram [expr {max($tallest_ram, [[[ord::get_db] findMaster $master_name] getHeight])}]
  set half [expr {(([llength $names] + 3) / 4) * 2}]
  dict set top_groups $master_name [lrange $names $half end]
  dict set groups $master_name [lrange $names 0 [expr {$half - 1}]]
}
if {[llength $rams] > 0} {
  lay_row $rams $core_bottom $core_left $core_right
  set top_rams {}
  foreach master_name $rams {
    if {[llength [dict get $top_groups $master_name]] > 0} {
      dict set groups $master_name [dict get $top_groups $master_name]
      lappend top_rams $master_name
    }
  }
  if {[llength $top_rams] > 0} {
    set top_y [snap_down [expr {$core_top - $tallest_ram - $m4_step}]]
    lay_row $top_rams $top_y $core_left $core_right
  }
}

# Set the register files in one row across the middle of the core
if {[llength $register_files] > 0} {
  set tallest 0
  foreach master_name $register_files {
    set tallest [expr {max($tallest, [[[ord::get_db] findMaster $master_name] getHeight])}]
  }
  set middle_y [snap_down [expr {($core_bottom + $core_top - $tallest) / 2}]]
  lay_row $register_files $middle_y $core_left $core_right
}

# Place and fix every macro
foreach placement $placements {
  lassign $placement name x y orientation
  place_macro -macro_name $name -location [list [expr {double($x) / $units}] [expr {double($y) / $units}]] \
    -orientation $orientation -exact
  [$block findInst $name] setPlacementStatus FIRM
}

# Cut the rows out of the channels, and drop the pieces too short to hold a tap cell. Cells are kept out
# of the channels because every pin of the two macros beside one leaves through it on M4.
set channel_halo [expr {ceil(double($widest_channel) / $units / 2 + 0.5)}]
cut_rows -halo_width_x $channel_halo -halo_width_y 2 -row_min_width $row_piece_min

# Check that the macros sit in the core with room between them, and that no M5 track crosses a pin
set gap [expr {int(ceil($pair_gap_min * $units))}]
set boxes {}
set crossed 0
foreach placement $placements {
  set inst [$block findInst [lindex $placement 0]]
  set box [$inst getBBox]
  if {[$box xMin] < $core_left || [$box xMax] > $core_right || [$box yMin] < [$core yMin] ||
      [$box yMax] > $core_top} {
    error "macro rows: [$inst getName] lies outside the core"
  }
  foreach other $boxes {
    if {[$box xMin] < [lindex $other 2] + $gap && [lindex $other 0] < [$box xMax] + $gap &&
        [$box yMin] < [lindex $other 3] + $gap && [lindex $other 1] < [$box yMax] + $gap} {
      error "macro rows: [$inst getName] lies within $pair_gap_min um of another macro"
    }
  }
  lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set first_track [expr {$m5_origin + ([$pin xMin] - $m5_origin + $m5_step - 1) / $m5_step * $m5_step}]
    if {$first_track <= [$pin xMax]} {
      incr crossed
    }
  }
}
if {$crossed > 0} {
  error "macro rows: an M5 track crosses $crossed macro pins"
}
puts "macro rows: [llength $placements] macros placed $pair_gap_min um or more apart, no M5 track crosses a pin"
