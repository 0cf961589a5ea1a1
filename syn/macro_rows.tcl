# Macro rows with pins between M5 tracks

# Narrowest channel, channel of the RAM rows and shortest piece of row, in um
set macro_channel_min 8.0
set ram_channel 12.96
set row_piece_min 14.0

# Keep the backs of a pair, and the macros of a stack, at least this far apart. The obstructions
# cover M1 to M4 up to the macro edge, and wide shapes on M4 need 0.072 um, so abutting edges that
# miss by a few nm fail spacing.
set pair_gap_min 0.1

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set gap [expr {int(ceil($pair_gap_min * $units))}]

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

proc snap_up {y} {
  global y_step
  return [expr {(($y + $y_step - 1) / $y_step) * $y_step}]
}

proc snap_down {y} {
  global y_step
  return [expr {($y / $y_step) * $y_step}]
}

proc microns {value} {
  global units
  return [format %.3f [expr {double($value) / $units}]]
}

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

# Sort instance names by their numeric indexes, then by name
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

# Name the memory that a macro belongs to, which is its path without the macro's own row and column
proc memory_of {name} {
  if {[regexp {^(.*)\.g_macro\.g_row\[\d+\]\.} $name -> memory]} {
    return $memory
  }
  return $name
}

proc by_memory {a b} {
  set order [string compare [memory_of $a] [memory_of $b]]
  return [expr {$order != 0 ? $order : [by_index $a $b]}]
}

# Collect the macros by master
set groups [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend groups [$master getName] [$inst getName]
  }
}
set macro_count 0
set tallest 0
foreach master_name [dict keys $groups] {
  set names [dict get $groups $master_name]
  dict set groups $master_name [lsort -command by_index $names]
  incr macro_count [llength $names]
  set tallest [expr {max($tallest, [[[ord::get_db] findMaster $master_name] getHeight])}]
  puts "macro rows: [llength $names] of $master_name"
}

# Build units of two stacks back to back. Every macro has its pins on M4 along its left edge, so the
# right stack is mirrored and each pin edge faces a channel. Macros of half the tallest height or less
# are stacked, so that every unit is about as tall as the tallest macro.
proc make_units {master_name names} {
  global tallest gap m5_step
  set master [[ord::get_db] findMaster $master_name]
  set height [$master getHeight]
  set depth [expr {max(1, $tallest / $height)}]
  set pitch [snap_up [expr {$height + $gap}]]
  set unit_list {}
  for {set index 0} {$index < [llength $names]} {incr index [expr {2 * $depth}]} {
    set members [lrange $names $index [expr {$index + 2 * $depth - 1}]]
    set left_count [expr {([llength $members] + 1) / 2}]
    set left [lrange $members 0 [expr {$left_count - 1}]]
    set right [lrange $members $left_count end]
    set width [expr {([llength $right] > 0 ? 2 : 1) * ([$master getWidth] + $m5_step) + $gap}]
    set unit_height [expr {($left_count - 1) * $pitch + $height}]
    lappend unit_list [dict create master $master_name left $left right $right width $width \
      height $unit_height pitch $pitch]
  }
  return $unit_list
}

# Sort the macros into data RAMs, the check-bit RAMs of the same words, and register files
set data_units {}
set check_units {}
set register_units {}
foreach master_name [lsort [dict keys $groups]] {
  set names [dict get $groups $master_name]
  set height [[[ord::get_db] findMaster $master_name] getHeight]
  if {![string match fakeram* $master_name]} {
    lappend register_units {*}[make_units $master_name [lsort -command by_memory $names]]
  } elseif {$height == $tallest} {
    lappend data_units {*}[make_units $master_name $names]
  } else {
    lappend check_units {*}[make_units $master_name $names]
  }
}

# Put each unit of check-bit RAMs between the data RAMs whose words it extends
set ram_units {}
set data_index 0
set check_count [llength $check_units]
for {set index 0} {$index < $check_count} {incr index} {
  set data_end [expr {([llength $data_units] * ($index + 1)) / $check_count}]
  set half [expr {($data_index + $data_end) / 2}]
  lappend ram_units {*}[lrange $data_units $data_index [expr {$half - 1}]] [lindex $check_units $index] \
    {*}[lrange $data_units $half [expr {$data_end - 1}]]
  set data_index $data_end
}
lappend ram_units {*}[lrange $data_units $data_index end]

set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set core_bottom [snap_up [$core yMin]]
set core_top [$core yMax]
set core_width [expr {$core_right - $core_left}]

# Sum the widths of units, each with room for its track offsets
proc units_width {unit_list} {
  set sum 0
  foreach unit $unit_list {
    incr sum [dict get $unit width]
  }
  return $sum
}

proc units_height {unit_list} {
  set height 0
  foreach unit $unit_list {
    set height [expr {max($height, [dict get $unit height])}]
  }
  return $height
}

# Take as many units for a row along the edge as leave the RAM channel between them
proc fill_edge_row {unit_list} {
  global core_width ram_channel units
  set count 0
  while {$count < [llength $unit_list]} {
    set next [lrange $unit_list 0 $count]
    if {[units_width $next] + ([llength $next] + 1) * $ram_channel * $units > $core_width} {
      break
    }
    incr count
  }
  return $count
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

# Stack macros upward from y, each with its pins on the M4 tracks
proc lay_stack {names x y pitch centres orientation} {
  global placements
  set level_y $y
  foreach name $names {
    lappend placements [list $name $x [expr {$level_y + [row_offset $level_y $centres]}] $orientation]
    incr level_y $pitch
  }
}

# Lay one row of units with channels of equal width between them and at both ends
set placements {}
set widest_channel 0
proc lay_row {label unit_list y} {
  global core_left core_width macro_channel_min gap placements widest_channel
  set count [llength $unit_list]
  set channel [expr {($core_width - [units_width $unit_list]) / ($count + 1)}]
  set masters [lsort -unique [lmap unit $unit_list {dict get $unit master}]]
  if {$channel < $macro_channel_min * $::units} {
    error "macro rows: channels of [microns $channel] um are too narrow for [join $masters { }]"
  }
  set x [expr {$core_left + $channel}]
  foreach unit $unit_list {
    set master [[ord::get_db] findMaster [dict get $unit master]]
    set width [$master getWidth]
    set pitch [dict get $unit pitch]
    lassign [pin_column $master] pin_low pin_high centres
    set end [expr {$x + [dict get $unit width]}]

    # Pins of the left stack face left, and those of the right stack are mirrored to face right
    set left_x [expr {$x + [track_offset $x $pin_low $pin_high]}]
    lay_stack [dict get $unit left] $left_x $y $pitch $centres R0
    set x [expr {$left_x + $width + $gap}]
    set mirrored_low [expr {$width - $pin_high}]
    set mirrored_high [expr {$width - $pin_low}]
    set right_x [expr {$x + [track_offset $x $mirrored_low $mirrored_high]}]
    lay_stack [dict get $unit right] $right_x $y $pitch $centres MY
    set x [expr {$end + $channel}]
  }
  set widest_channel [expr {max($widest_channel, $channel)}]
  puts "macro rows: $label row of $count units ([join $masters {, }]) at y [microns $y] um,\
    channels [format %.2f [expr {double($channel) / $::units}]] um"
}

# Fill a row along the bottom and one along the top edge of the core with RAM units, and set the rest
# with the register files in a row across the middle
set bottom_count [fill_edge_row $ram_units]
set bottom_units [lrange $ram_units 0 [expr {$bottom_count - 1}]]
set ram_units [lrange $ram_units $bottom_count end]
set top_count [fill_edge_row [lreverse $ram_units]]
set top_units [lrange $ram_units end-[expr {$top_count - 1}] end]
set ram_units [lrange $ram_units 0 end-$top_count]
set half [expr {[llength $ram_units] / 2}]
set middle_units [concat [lrange $ram_units 0 [expr {$half - 1}]] $register_units \
  [lrange $ram_units $half end]]

if {[llength $bottom_units] > 0} {
  lay_row bottom $bottom_units $core_bottom
}
if {[llength $top_units] > 0} {
  set top_y [snap_down [expr {$core_top - [units_height $top_units] - $m4_step}]]
  lay_row top $top_units $top_y
}
if {[llength $middle_units] > 0} {
  set middle_y [snap_down [expr {($core_bottom + $core_top - [units_height $middle_units]) / 2}]]
  lay_row middle $middle_units $middle_y
}
if {[llength $placements] != $macro_count} {
  error "macro rows: [llength $placements] of $macro_count macros are in a row"
}

# Place and fix every macro
foreach placement $placements {
  lassign $placement name x y orientation
  place_macro -macro_name $name -location [list [microns $x] [microns $y]] -orientation $orientation -exact
  [$block findInst $name] setPlacementStatus FIRM
}

# Cut the rows out of the channels, and drop the pieces too short to hold a tap cell. Cells are kept out
# of the channels because every pin of the two macros beside one leaves through it on M4.
set channel_halo [expr {ceil(double($widest_channel) / $units / 2 + 0.5)}]
cut_rows -halo_width_x $channel_halo -halo_width_y 2 -row_min_width $row_piece_min

# Check that the macros sit in the core with room between them, and that no M5 track crosses a pin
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
