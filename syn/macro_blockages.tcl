# A fakeregfile_128x64 macro has its pins on M4 at its left edge, 76 nm short of its M4
# obstruction. Where an M5 track runs just past a pin, in that strip, the router lands its via
# there and stretches the pin's M4 to minimum area across the strip, beside the macro's wide
# supply rectangles. The layer above the pins is therefore blocked from the pins' outer edge to
# the obstruction over the macro's height, so that every such pin is entered on M4 from outside
# the macro. Only pins left of the obstruction, as on this macro, are looked for, and a macro
# whose pins lie inside its obstruction gets nothing. The router notes, and does not count,
# each supply strap that crosses these obstructions. The flow deletes them before it writes
# its final DEF, from which the GDS is made.
set block [ord::get_db_block]

# STRIPS PER MASTER
# Each strip is a list of layer, left, bottom, right and top, in the master's own coordinates.
proc macro_pin_strips {master} {
  set strips {}
  foreach obs [$master getObstructions] {
    set layer [$obs getTechLayer]
    if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
      continue
    }
    set pin_lefts {}
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] ne "SIGNAL"} {
        continue
      }
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          if {[$box getTechLayer] eq $layer && [$box xMax] <= [$obs xMin]
              && [$box yMin] >= [$obs yMin] && [$box yMax] <= [$obs yMax]} {
            lappend pin_lefts [$box xMin]
          }
        }
      }
    }
    set upper [[$layer getUpperLayer] getUpperLayer]
    if {$pin_lefts ne "" && $upper ne "NULL"} {
      set left [tcl::mathfunc::min {*}$pin_lefts]
      lappend strips [list $upper $left [$obs yMin] [$obs xMin] [$obs yMax]]
    }
  }
  return $strips
}

# OBSTRUCTIONS PER INSTANCE
set count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width [$master getWidth]
  set height [$master getHeight]
  set bbox [$inst getBBox]
  set x0 [$bbox xMin]
  set y0 [$bbox yMin]
  set orient [$inst getOrient]
  foreach strip [macro_pin_strips $master] {
    lassign $strip layer left bottom right top
    if {$orient ni {R0 MY MX R180}} {
      utl::error FLW 801 "[$inst getName] is placed $orient, for which no pin strip is drawn"
    }
    # A mirror about the vertical axis (MY, R180) flips x, one about the horizontal (MX, R180) y
    if {$orient in {MY R180}} {
      lassign [list [expr {$width - $right}] [expr {$width - $left}]] left right
    }
    if {$orient in {MX R180}} {
      lassign [list [expr {$height - $top}] [expr {$height - $bottom}]] bottom top
    }
    set rect [list [expr {$x0 + $left}] [expr {$y0 + $bottom}] [expr {$x0 + $right}] [expr {$y0 + $top}]]
    odb::dbObstruction_create $block $layer {*}$rect
    incr count
  }
}
utl::info FLW 802 "Routing obstructions over the pin strips of macros: $count"
