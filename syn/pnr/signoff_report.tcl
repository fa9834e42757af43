# Slack at each corner, the clocks and the routing of signal nets

source [file join [file dirname [info script]] clock_insertion.tcl]

# Read the port clock's source latency back from the constraints in force
set sdc_file $::env(OBJECTS_DIR)/6_signoff.sdc
write_sdc -no_timestamp $sdc_file
set sdc [open $sdc_file]
set port_latency none
foreach line [split [read $sdc] "\n"] {
  regexp {^set_clock_latency -source\s+(?:-\S+\s+)*(-?[0-9.]+)\s+\[get_clocks \{port_clock\}\]} \
    $line -> port_latency
}
close $sdc

# Show one input path in full, with the port clock's latency and the tree
report_checks -from [all_inputs -no_clocks] -path_delay min -corner BC \
  -format full_clock_expanded

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]

# Write the worst slack and total negative slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $channel [format "slack %s %s worst %.4f total %.4f" $corner $check $worst $total]
  }
}

# Write the insertion delay of each corner and the clock settings
foreach corner $::env(CORNERS) {
  lassign [clock_insertion core_clock $corner] low high
  puts $channel [format "insertion %s min %.2f max %.2f" $corner $low $high]
}
puts $channel "core_clock propagated [get_property [get_clocks core_clock] is_propagated]"
foreach clock {core_clock port_clock} {
  puts $channel [format "%s period %.2f" $clock [get_property [get_clocks $clock] period]]
}

# Count the messages of the constraint check on ports without delays,
# unconstrained endpoints and registers without a clock
sta::redirect_string_begin
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock
set text [sta::redirect_string_end]
puts "Constraint check:\n$text"
set messages [llength [lsearch -all -inline -not -exact [split [string trim $text] "\n"] ""]]
puts $channel "constraint messages $messages"
puts $channel "port_clock source latency $port_latency configured $::env(GNA_CLOCK_LATENCY)"

# Count the signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "nets $nets unrouted $unrouted"

# Count opens, dead ends and loops in the wires by metal, with the check that
# the layout tool's hook of the release check provides
source $::env(GNA_WIRING_TCL)
puts $channel "wiring faults [wiring_faults]"
close $channel
puts "Signoff figures in $report_file"
