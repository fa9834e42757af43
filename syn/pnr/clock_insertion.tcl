# Clock-tree insertion delay at the register clock pins

# Return the least and greatest rise latency of a clock at one corner
proc clock_insertion {clock corner} {
  sta::redirect_string_begin
  report_clock_latency -clock $clock -corner $corner -digits 2
  set text [sta::redirect_string_end]

  # Take the total of the rise edge block
  set in_rise 0
  foreach line [split $text "\n"] {
    if {[string match "rise -> rise*" [string trim $line]]} {
      set in_rise 1
    } elseif {$in_rise && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> low high]} {
      return [list $low $high]
    }
  }
  error "no rise latency of $clock at corner $corner in:\n$text"
}

# Print the insertion delay of core_clock at each corner into the log
proc report_clock_insertion {} {
  foreach corner $::env(CORNERS) {
    lassign [clock_insertion core_clock $corner] low high
    puts [format "Clock insertion delay of core_clock at %s: min %.2f max %.2f" $corner $low $high]
  }
}
