# Macro pins between the M5 tracks

# Shift each macro along x by less than half an M5 pitch, so that its pins on
# M4 sit midway between two M5 tracks. Where a track crosses such a pin, the
# router drops a via onto it and runs up M5 in the 0.1 um strip between the
# macro's edge and its M4 obstruction, which leaves hundreds of spacing
# violations and shorts at the 128x64 regfile's pins.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set tracks [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set origin [lindex $tracks 0]
set pitch [expr {[lindex $tracks 1] - $origin}]
set grid [expr {max(1, [$tech getManufacturingGrid])}]
set core [$block getCoreArea]

# Return the least distance from an M5 track to any pin span shifted by shift
proc track_clearance {spans shift origin pitch} {
  set least $pitch
  foreach span $spans {
    lassign $span low high
    set low [expr {$low + $shift}]
    set high [expr {$high + $shift}]
    set track [expr {$origin + int(ceil(double($low - $origin) / $pitch)) * $pitch}]
    if {$track <= $high} {
      return 0
    }
    set below [expr {$track - $pitch}]
    set least [expr {min($least, $track - $high, $low - $below)}]
  }
  return $least
}

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Collect the distinct x spans of the signal pins on M4
  set spans {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set on_m4 0
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne "NULL" && [[$box getTechLayer] getName] eq "M4"} {
          set on_m4 1
        }
      }
    }
    if {$on_m4} {
      set bbox [$iterm getBBox]
      lappend spans [list [$bbox xMin] [$bbox xMax]]
    }
  }
  set spans [lsort -unique $spans]
  if {$spans eq {}} {
    continue
  }

  # Pick the shift with the widest clearance, the smallest on a tie
  lassign [$inst getLocation] x y
  set width [expr {[[$inst getBBox] xMax] - [[$inst getBBox] xMin]}]
  set best_shift 0
  set best [track_clearance $spans 0 $origin $pitch]
  for {set step $grid} {$step <= $pitch / 2} {incr step $grid} {
    foreach shift [list $step [expr {-$step}]] {
      if {$x + $shift < [$core xMin] || $x + $shift + $width > [$core xMax]} {
        continue
      }
      set clearance [track_clearance $spans $shift $origin $pitch]
      if {$clearance > $best} {
        set best $clearance
        set best_shift $shift
      }
    }
  }

  # Move the macro and keep its status
  if {$best_shift != 0} {
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $best_shift}] $y
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "Macro alignment: $moved macros moved so that their M4 pins lie between M5 tracks"
