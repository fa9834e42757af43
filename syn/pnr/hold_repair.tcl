# Clock root delay and hold repair

source [file join [file dirname [info script]] clock_root.tcl]

# Pad every short path at the fast corner. The 50 ps uncertainty of the
# constraints also counts for hold, and inputs may change 40 ps after the port
# clock's edge. Registers with a feedback mux therefore need more buffers than
# the default budget of 20 percent of the cells.
set hold_args [list -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 \
  -warn_on_max_buffer_count -verbose]

# Delay the root first, since it moves every port path. Setup repair follows a
# delay, because after global routing the flow's own setup repair has run.
proc repair_after_root {parasitics hold_args} {
  if {[pad_clock_root $parasitics] > 0} {
    repair_timing -setup
  }
  repair_timing {*}$hold_args
}

if {[grt::have_routes]} {
  # Route the new buffers incrementally
  estimate_parasitics -global_routing
  global_route -start_incremental
  repair_after_root -global_routing $hold_args
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
  repair_after_root -placement $hold_args
  detailed_placement
  estimate_parasitics -placement
}

# Print the insertion delay, which sets the port clock's latency
report_clock_insertion
