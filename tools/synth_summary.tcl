# Synthesis results table

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc field {text pattern what path} {
  if {![regexp -line $pattern $text -> value]} {
    error "synth_summary: no $what in $path"
  }
  return $value
}

lassign $argv dir
set tops [lrange $argv 1 end]
if {$dir eq "" || [llength $tops] == 0} {
  error "synth_summary: expected a folder and at least one top"
}

set header [format "%-10s %9s %9s %10s %6s %10s %9s %9s %12s %9s" \
  top cells registers cell_area macros macro_area estimate wns tns failing]
set lines [list $header]
foreach top $tops {
  set base $dir/$top

  # Cells, registers, area and slack of the netlist
  set results [read_text $base/results.txt]
  set cells [field $results {^cells (\d+)$} cells $base/results.txt]
  set registers [field $results {^registers (\d+)$} registers $base/results.txt]
  set area [field $results {^area (\S+)$} area $base/results.txt]
  set wns [field $results {^worst slack (\S+)$} "worst slack" $base/results.txt]
  set tns [field $results {^total negative slack (\S+)$} "total negative slack" $base/results.txt]

  # Macros of the top's own cell table
  set usage [read_text $base/cells.txt]
  set macros 0
  set macro_area 0.0
  set in_top 0
  foreach line [split $usage \n] {
    if {[regexp {^=== (\S+) ===$} $line -> module]} {
      set in_top [expr {$module eq $top}]
    } elseif {$in_top && [regexp {^\s*(\d+)\s+(\S+)\s+fake\S+$} $line -> count cell_area]} {
      incr macros $count
      set macro_area [expr {$macro_area + $cell_area}]
    }
  }

  # Slack by the layout estimate of the build
  set log [read_text $base/synth.log]
  if {[regexp {the clock of \d+ ps is met with (\d+) ps to spare} $log -> spare]} {
    set estimate $spare
  } elseif {[regexp {the clock of \d+ ps is missed by (\d+) ps} $log -> missed]} {
    set estimate -$missed
  } else {
    error "synth_summary: no estimate of the clock in $base/synth.log"
  }

  # Failing endpoints of the netlist
  set failing [regexp -all -line {^Endpoint } [read_text $base/setup_endpoints.txt]]

  lappend lines [format "%-10s %9d %9d %10.0f %6d %10.0f %9d %9.0f %12.0f %9d" \
    $top $cells $registers [expr {$area - $macro_area}] $macros $macro_area \
    $estimate $wns $tns $failing]
}

set channel [open $dir/summary.txt w]
puts $channel [join $lines \n]
close $channel
puts [join $lines \n]
puts "synth: table in $dir/summary.txt (areas in um2, times in ps)"
