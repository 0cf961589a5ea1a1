# Macro pin edge keep-out

# Close the gap that a macro's M4 obstruction leaves along its pin edge. The register files keep M4
# open for 0.1 um inside that edge, and their M4 power stripes start 0.048 um inside it, between the
# pins. Metal that the router puts into the gap is too close to those wide stripes, and the layouts of
# the syndrome store did not route clean there. The fakeram macros have their obstruction over the
# whole edge already, so they are left as they are.
set pin_layer_name M4
set pin_layer [[ord::get_db_tech] findLayer $pin_layer_name]

# Collect the macro masters in use
set masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [lsearch -exact $masters $master] < 0} {
    lappend masters $master
  }
}

foreach master $masters {
  set name [$master getName]

  # Find the pin column, which must lie on the pin layer along the left edge
  set pin_high ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] ne $pin_layer_name || [$box xMin] != 0} {
          error "pin edge keep-out: $name pin [$mterm getName] is not on $pin_layer_name at the left edge"
        }
        if {$pin_high eq "" || [$box xMax] > $pin_high} {
          set pin_high [$box xMax]
        }
      }
    }
  }
  if {$pin_high eq ""} {
    error "pin edge keep-out: $name has no signal pins"
  }

  # Find where the obstruction on the pin layer starts
  set obstruction_low ""
  foreach box [$master getObstructions] {
    if {[[$box getTechLayer] getName] ne $pin_layer_name || [$box yMin] != 0 ||
        [$box yMax] != [$master getHeight]} {
      continue
    }
    if {$obstruction_low eq "" || [$box xMin] < $obstruction_low} {
      set obstruction_low [$box xMin]
    }
  }
  if {$obstruction_low eq ""} {
    error "pin edge keep-out: $name has no full-height obstruction on $pin_layer_name"
  }
  if {$obstruction_low == 0} {
    puts "pin edge keep-out: $name is obstructed up to its pin edge already"
    continue
  }
  if {$obstruction_low <= $pin_high} {
    error "pin edge keep-out: $name obstruction starts within its pins"
  }

  # Extend the obstruction over the gap, pins included, as the fakeram macros have it
  odb::dbBox_create $master $pin_layer 0 0 $obstruction_low [$master getHeight]
  set units [[ord::get_db_tech] getDbUnitsPerMicron]
  puts [format "pin edge keep-out: %s obstructed on %s from its pin edge to %.3f um" $name $pin_layer_name \
    [expr {double($obstruction_low) / $units}]]
}
