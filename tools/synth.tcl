# Synthesis and timing at the slow corner

# Read the settings of the command line
array set opt {
  units {} blackboxes {} dont_use {} defines {} parameters {} lefs {} stages {} netlist {}
  threads 1 paths 1000 endpoints 200000 memory_limit 4096 slew_limit 320
}
set known [concat top files sdc out libs [array names opt]]
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    error "synth.tcl: expected name=value, got '$word'"
  }
  set name [string range $word 0 [expr {$split_at - 1}]]
  if {[lsearch -exact $known $name] < 0} {
    error "synth.tcl: unknown setting $name"
  }
  set opt($name) [string range $word [expr {$split_at + 1}] end]
}
foreach name {top files sdc out libs} {
  if {![info exists opt($name)] || $opt($name) eq ""} {
    error "synth.tcl: missing $name="
  }
}
file mkdir $opt(out)

# Expand a file list: sources, nested -f lists, include folders and defines
proc read_file_list {path sources_var includes_var defines_var} {
  upvar $sources_var sources $includes_var includes $defines_var defines
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words {}
  foreach line [split $text \n] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}[regexp -all -inline {\S+} $line]
  }
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -f - -F {
        incr i
        read_file_list [lindex $words $i] sources includes defines
      }
      +incdir+* {
        lappend includes {*}[lrange [split [string range $word 8 end] +] 0 end]
      }
      -I* {
        lappend includes [string range $word 2 end]
      }
      +define+* {
        lappend defines {*}[lrange [split [string range $word 8 end] +] 0 end]
      }
      -D* {
        lappend defines [string range $word 2 end]
      }
      default {
        lappend sources $word
      }
    }
  }
}

set sources {}
set includes {}
set defines $opt(defines)
read_file_list $opt(files) sources includes defines
set parameters [expr {[llength $opt(parameters)] > 0 ? " at [join $opt(parameters) {, }]" : ""}]
puts "synth: $opt(top)$parameters from [llength $sources] sources in $opt(files)"

# Read the libraries in the order given. The first sets the time unit, so the
# macros, whose Liberty counts in ns, must come last.
set_thread_count $opt(threads)
foreach lib $opt(libs) {
  read_liberty $lib
}

# Read the layout views for the wire estimate
foreach lef $opt(lefs) {
  read_lef $lef
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}

# Read the sources, keep the units apart and keep register polarity
set read_args [list -top $opt(top)]
foreach dir [lsort -unique $includes] {
  lappend read_args -include $dir
}
foreach define [lsort -unique $defines] {
  lappend read_args -define $define
}
foreach parameter $opt(parameters) {
  lappend read_args -parameter $parameter
}
foreach module $opt(blackboxes) {
  lappend read_args -blackbox $module
}
# Name each black box by its parameters, since eqcheck refuses a netlist with
# parameters on an instance
if {[llength $opt(blackboxes)] > 0} {
  lappend read_args -boxes_by_parameters
}
read_rtl {*}$read_args {*}$sources
if {[lsearch -exact $opt(units) $opt(top)] < 0} {
  foreach unit $opt(units) {
    set_keep_hierarchy $unit
  }
}
set_design_rules -same_polarity
set_memory_limit $opt(memory_limit)

# Read the constraints
read_sdc $opt(sdc)

# Build, and keep the inner stages for the equivalence check if asked
puts "synth: building $opt(top)"
if {$opt(stages) ne ""} {
  synthesize -stages $opt(stages)
} else {
  synthesize
}

# Write the netlist and reports
set out $opt(out)
if {$opt(netlist) eq ""} {
  set opt(netlist) $out/$opt(top).v
}
write_netlist $opt(netlist)
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate > $out/estimate.txt
report_check_types > $out/design_rules.txt
report_checks -path_count 20 -digits 1 > $out/setup_worst.txt
report_checks -path_count $opt(paths) -slack_max 0 -digits 1 > $out/setup_failing.txt
report_checks -path_count $opt(endpoints) -slack_max 0 -format end -digits 1 > $out/setup_endpoints.txt
report_self_check > $out/self_check.txt

# Group the failing endpoints by instance, start and end, bits folded together
proc bus_name {name} {
  set port [expr {[string first / $name] < 0}]
  regsub {\$_[A-Za-z0-9_]+} $name {} name
  regsub {/[A-Za-z0-9_]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  if {$port} {
    append name " (port)"
  }
  return $name
}

proc instance_of {name} {
  if {[regexp {^([^/.]+)[/.]} $name -> instance]} {
    regsub -all {\[[0-9]+\]} $instance {[*]} instance
    return $instance
  }
  return top
}

array set group_count {}
array set group_worst {}
array set group_end {}
set channel [open $out/setup_endpoints.txt r]
while {[gets $channel line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
    if {$line ne "" && $line ne "no path is found" && ![string match "# generated-by:*" $line]} {
      error "synth.tcl: unparsed line in setup_endpoints.txt: $line"
    }
    continue
  }
  set key [list [instance_of $end] [bus_name $start] [bus_name $end]]
  if {![info exists group_count($key)]} {
    set group_count($key) 0
    set group_worst($key) $slack
    set group_end($key) $end
  }
  incr group_count($key)
  if {$slack < $group_worst($key)} {
    set group_worst($key) $slack
    set group_end($key) $end
  }
}
close $channel

set endpoints 0
foreach key [array names group_count] {
  incr endpoints $group_count($key)
}
if {$endpoints >= $opt(endpoints)} {
  error "synth.tcl: the list of failing endpoints is cut at $opt(endpoints); raise endpoints="
}

# Report the worst path of each group in full. Delay in stages whose output slew is
# over the library limit is summed apart, because layout buffers those nets.
set paths_file $out/setup_group_paths.txt
close [open $paths_file w]
set rows {}
foreach key [array names group_count] {
  report_checks -to $group_end($key) -digits 1 >> $paths_file
}
array set slow {}
set channel [open $paths_file r]
set end ""
while {[gets $channel line] >= 0} {
  if {[regexp {^Endpoint (\S+), slack} $line -> end]} {
    set slow($end) 0.0
  } elseif {$end ne "" && [regexp {^\s+(\S+)\s+\S+\s+[v^]\s+\d+\s+\S+\s+(\S+)\s} $line -> delay slew]} {
    if {$slew > $opt(slew_limit)} {
      set slow($end) [expr {$slow($end) + $delay}]
    }
  }
}
close $channel
foreach key [array names group_count] {
  if {![info exists slow($group_end($key))]} {
    error "synth.tcl: no path reported to $group_end($key)"
  }
  lappend rows [list {*}$key $group_count($key) $group_worst($key) $slow($group_end($key))]
}

set channel [open $out/setup_groups.txt w]
puts $channel [format "%-12s %9s %9s %9s  %s -> %s" instance endpoints worst slow_nets start end]
foreach row [lsort -real -index 4 $rows] {
  lassign $row instance start end count worst slow_delay
  puts $channel [format "%-12s %9d %9.1f %9.1f  %s -> %s" \
    $instance $count $worst $slow_delay $start $end]
}
close $channel
puts "synth: $endpoints failing endpoints in [llength $rows] groups, $out/setup_groups.txt"
puts "synth: reports in $out"
