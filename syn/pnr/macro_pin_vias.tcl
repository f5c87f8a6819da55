# Some macros leave their pin layer free between the pins and the obstruction, while their own
# supply straps on that layer start within the spacing of a via's metal. A via dropped onto such a
# pin from above cannot meet the spacing to the straps, so the cut layer above the pins is blocked
# over that strip and the router enters these pins along the pin layer from outside the macro.
set block [ord::get_db_block]

# STRIP DEPTH PER MASTER
set strip_masters [dict create]
foreach lib [[ord::get_db] getLibs] {
  foreach master [$lib getMasters] {
    if {![$master isBlock]} {
      continue
    }
    set pin_layer ""
    set pin_x_min [$master getWidth]
    set pin_x_max 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] in {POWER GROUND}} {
        continue
      }
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          if {$pin_layer ne "" && [$box getTechLayer] ne $pin_layer} {
            error "macro_pin_vias: [$master getName] has signal pins on more than one layer"
          }
          set pin_layer [$box getTechLayer]
          set pin_x_min [expr {min($pin_x_min, [$box xMin])}]
          set pin_x_max [expr {max($pin_x_max, [$box xMax])}]
        }
      }
    }
    if {$pin_layer eq ""} {
      continue
    }
    if {$pin_x_min != 0} {
      error "macro_pin_vias: [$master getName] has its pins off its left edge"
    }
    set obs_x_min [$master getWidth]
    foreach box [$master getObstructions] {
      if {[$box getTechLayer] eq $pin_layer} {
        set obs_x_min [expr {min($obs_x_min, [$box xMin])}]
      }
    }
    if {$obs_x_min > $pin_x_max} {
      dict set strip_masters [$master getName] [list [$pin_layer getUpperLayer] $obs_x_min]
      puts "macro_pin_vias: [$master getName] gets [[$pin_layer getUpperLayer] getName] blocked\
        [expr {$obs_x_min / 1000.0}] um into its pin edge"
    }
  }
}

# STRIPS OVER PLACED MACROS
set strips 0
foreach inst [$block getInsts] {
  set name [[$inst getMaster] getName]
  if {![dict exists $strip_masters $name]} {
    continue
  }
  lassign [dict get $strip_masters $name] cut_layer depth
  set bbox [$inst getBBox]
  switch [$inst getOrient] {
    R0 - MX {
      set x1 [$bbox xMin]
      set x2 [expr {[$bbox xMin] + $depth}]
    }
    MY - R180 {
      set x1 [expr {[$bbox xMax] - $depth}]
      set x2 [$bbox xMax]
    }
    default {
      error "macro_pin_vias: [$inst getName] is placed [$inst getOrient], with its pins off the vertical edges"
    }
  }
  odb::dbObstruction_create $block $cut_layer $x1 [$bbox yMin] $x2 [$bbox yMax]
  incr strips
}
puts "macro_pin_vias: $strips macros"
