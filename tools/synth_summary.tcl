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

set header [format "%-20s %9s %9s %10s %6s %10s %9s %9s %12s %9s" \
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

  # Cells, area and macros of each module, and of the whole hierarchy
  set usage [read_text $base/cells.txt]
  set modules {}
  set module ""
  foreach line [split $usage \n] {
    if {[regexp {^=== (.+) ===$} $line -> module]} {
      lappend modules $module
      set module_cells($module) 0
      set module_area($module) 0.0
      set module_macros($module) 0
      set module_macro_area($module) 0.0
    } elseif {$module eq ""} {
      continue
    } elseif {[regexp {^\s*(\d+)\s+(\S+)\s+cells$} $line -> count cell_area]} {
      set module_cells($module) $count
      set module_area($module) $cell_area
    } elseif {[regexp {^\s*(\d+)\s+(\S+)\s+fake\S+$} $line -> count cell_area]} {
      incr module_macros($module) $count
      set module_macro_area($module) [expr {$module_macro_area($module) + $cell_area}]
    }
  }
  # A flat netlist's table is named by its module, which may differ from the top's folder
  if {"design hierarchy" in $modules} {
    set whole "design hierarchy"
  } elseif {$top in $modules} {
    set whole $top
  } elseif {[llength $modules] == 1} {
    set whole [lindex $modules 0]
  } else {
    error "synth_summary: no cell table of the whole of $top in $base/cells.txt"
  }
  set macros $module_macros($whole)
  set macro_area $module_macro_area($whole)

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

  lappend lines [format "%-20s %9d %9d %10.0f %6d %10.0f %9d %9.0f %12.0f %9d" \
    $top $cells $registers [expr {$area - $macro_area}] $macros $macro_area \
    $estimate $wns $tns $failing]

  # Kept modules of the top, one line each
  if {$whole eq "design hierarchy"} {
    foreach module $modules {
      if {$module eq $whole} {
        continue
      }
      lappend lines [format "%-20s %9d %9s %10.0f %6d %10.0f" "  $module" $module_cells($module) - \
        [expr {$module_area($module) - $module_macro_area($module)}] \
        $module_macros($module) $module_macro_area($module)]
    }
  }
}

set channel [open $dir/summary.txt w]
puts $channel [join $lines \n]
close $channel
puts [join $lines \n]
puts "synth: table in $dir/summary.txt (areas in um2, times in ps)"
