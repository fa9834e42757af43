# Hold repair with room for more buffers

# Pad every short path at the fast corner. The 50 ps uncertainty of the
# constraints also counts for hold, so nearly every register with a feedback
# mux needs two or three buffers, more than the default budget of 20 percent.
set hold_args [list -hold -hold_margin 0 -max_buffer_percent 60 -verbose]

if {[grt::have_routes]} {
  # Route the new buffers incrementally
  estimate_parasitics -global_routing
  global_route -start_incremental
  repair_timing {*}$hold_args
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
  repair_timing {*}$hold_args
  detailed_placement
  estimate_parasitics -placement
}
