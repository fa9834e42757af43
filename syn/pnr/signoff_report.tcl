# Slack at each corner and the routing of signal nets

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set channel [open $report_file w]

# Write the worst slack and total negative slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $channel [format "slack %s %s worst %.2f total %.2f" $corner $check $worst $total]
  }
}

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
close $channel
puts "Signoff figures in $report_file"
