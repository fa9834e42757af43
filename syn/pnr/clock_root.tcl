# Clock root delay up to the port clock's latency

source [file join [file dirname [info script]] clock_insertion.tcl]

# Least insertion delay of core_clock over the corners
proc least_clock_insertion {} {
  set least {}
  foreach corner $::env(CORNERS) {
    set low [lindex [clock_insertion core_clock $corner] 0]
    if {$least eq {} || $low < $least} {
      set least $low
    }
  }
  return $least
}

# Lengthen the tree at its root until its least insertion delay reaches the
# port clock's latency plus a margin, and return the number of buffers added.
# The latency is the budget's figure for the clock edge at the neighbouring
# units, and a tree shorter than it would launch outputs earlier and capture
# inputs earlier than the budget assumes. Each buffer goes in between the clock
# port and every load of its net, so the tree's own skew is kept.
proc pad_clock_root {parasitics} {
  set latency $::env(GNA_CLOCK_LATENCY)
  set margin [expr {$::env(CLOCK_ROOT_MARGIN) + $::env(CLOCK_ROOT_MARGIN_SHARE) * $latency}]
  set target [expr {$latency + $margin}]
  set cell $::env(CLOCK_ROOT_BUF_CELL)
  set added 0
  set start [least_clock_insertion]
  while {1} {
    set least [least_clock_insertion]
    if {$least >= $target} {
      break
    }
    if {$added >= $::env(CLOCK_ROOT_MAX_BUFFERS)} {
      error [format "clock root: least insertion delay %.2f ps after %d buffers, short of %.2f ps" \
        $least $added $target]
    }
    # Place it at the root's first cell, so that the wire from the port keeps its ideal drive
    set net [[[ord::get_db_block] findBTerm clk_i] getNet]
    set root [[lindex [$net getITerms] 0] getInst]
    lassign [$root getLocation] x y
    set micron [[ord::get_db_block] getDbUnitsPerMicron]
    set buffer [insert_buffer -net [$net getName] -buffer_cell $cell \
      -location [list [expr {double($x) / $micron}] [expr {double($y) / $micron}]] \
      -buffer_name clock_root_pad -net_name clock_root_pad_net]
    incr added

    # Mark the new net as part of the clock for the router
    foreach iterm [$buffer getITerms] {
      if {[$iterm isOutputSignal]} {
        [$iterm getNet] setSigType CLOCK
      }
    }
    detailed_placement
    estimate_parasitics $parasitics
  }
  puts [format "Clock root: least insertion delay %.2f ps, %d buffers added, %.2f ps after, latency %s ps, margin %.2f ps" \
    $start $added $least $latency $margin]
  return $added
}
