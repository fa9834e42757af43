# M5 blockage at the macro pin edges

# Keep M5 off the strip between each macro's M4 signal pins and its M4
# obstruction, and off the first track outside the pins. About one pin in four
# of the 128x64 regfile lies in line with a supply bar that starts 24 nm past
# the pin, so a via that the router drops in that strip, with its M4 patch,
# shorts the bar or crowds the obstruction. With M5 blocked there, each pin is
# reached on M4 from outside the macro.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set m4 [$tech findLayer M4]
set m5 [$tech findLayer M5]
set pitch [$m5 getPitch]

# Give the span of a box on the macro's pin edge
proc edge_span {box side} {
  if {$side eq "left"} {
    return [list [$box xMin] [$box xMax]]
  }
  return [list [expr {-[$box xMax]}] [expr {-[$box xMin]}]]
}

set count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set bbox [$inst getBBox]
  set transform [odb::dbTransform]
  $transform setOrient [$inst getOrient]
  $transform setOffset [$inst getOrigin]

  # Find the M4 signal pins and the side they sit on
  set pins {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] eq $m4} {
          set rect [$box getBox]
          $transform apply $rect
          lappend pins $rect
        }
      }
    }
  }
  if {$pins eq {}} {
    continue
  }
  set left [expr {abs([[lindex $pins 0] xMin] - [$bbox xMin])
                  < abs([[lindex $pins 0] xMax] - [$bbox xMax])}]
  set side [expr {$left ? "left" : "right"}]

  # Measure the pins' reach and the nearest M4 obstruction, counted inward
  # from the pin edge
  set edge [expr {$left ? [$bbox xMin] : -[$bbox xMax]}]
  set reach 0
  foreach rect $pins {
    lassign [edge_span $rect $side] low high
    set reach [expr {max($reach, $high - $edge)}]
  }
  set inner {}
  foreach obstruction [$master getObstructions] {
    if {[$obstruction getTechLayer] ne $m4} {
      continue
    }
    set rect [$obstruction getBox]
    $transform apply $rect
    lassign [edge_span $rect $side] low high
    if {$low - $edge >= $reach && ($inner eq {} || $low - $edge < $inner)} {
      set inner [expr {$low - $edge}]
    }
  }

  # Skip macros whose M4 obstruction covers the pins, as the fakeram7's does
  if {$inner eq {} || $inner <= $reach} {
    continue
  }

  # Block M5 from one track outside the edge to the obstruction
  set outer [expr {$pitch * 3 / 4}]
  if {$left} {
    set x0 [expr {[$bbox xMin] - $outer}]
    set x1 [expr {[$bbox xMin] + $inner}]
  } else {
    set x0 [expr {[$bbox xMax] - $inner}]
    set x1 [expr {[$bbox xMax] + $outer}]
  }
  odb::dbObstruction_create $block $m5 $x0 [$bbox yMin] $x1 [$bbox yMax]
  incr count
}
puts "Pin strip blockage: M5 blocked at the pin edge of $count macros"
