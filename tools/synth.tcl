# Synthesis and timing at the slow corner

# Read the words of the command line
array set opt {
  units {} dont_use {} defines {} lefs {} threads 1 paths 5000
}
foreach word $argv {
  set split_at [string first = $word]
  if {$split_at < 1} {
    error "synth.tcl: expected name=value, got '$word'"
  }
  set opt([string range $word 0 [expr {$split_at - 1}]]) [string range $word [expr {$split_at + 1}] end]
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
puts "synth: $opt(top) from [llength $sources] sources in $opt(files)"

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

# Sources, kept units and register rules
set read_args [list -top $opt(top)]
foreach dir [lsort -unique $includes] {
  lappend read_args -include $dir
}
foreach define [lsort -unique $defines] {
  lappend read_args -define $define
}
read_rtl {*}$read_args {*}$sources
if {[lsearch -exact $opt(units) $opt(top)] < 0} {
  foreach unit $opt(units) {
    set_keep_hierarchy $unit
  }
}
set_design_rules -same_polarity

# Constraints and build
read_sdc $opt(sdc)
puts "synth: building $opt(top)"
synthesize

# Netlist and reports
set out $opt(out)
write_netlist $out/$opt(top).v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate > $out/estimate.txt
report_check_types > $out/design_rules.txt
report_checks -path_count 20 -digits 1 > $out/setup_worst.txt
report_checks -path_count $opt(paths) -slack_max 0 -digits 1 > $out/setup_failing.txt
report_checks -path_count $opt(paths) -slack_max 0 -format end -digits 1 > $out/setup_endpoints.txt
report_self_check > $out/self_check.txt

# Group the failing endpoints by instance, start and end, bits folded together
proc bus_name {name} {
  regsub {\$_[A-Za-z0-9_]+} $name {} name
  regsub {/[A-Za-z0-9_]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

proc instance_of {name} {
  if {[regexp {^([^/.]+)[/.]} $name -> instance]} {
    return $instance
  }
  return top
}

array set group_count {}
array set group_worst {}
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
  }
  incr group_count($key)
  if {$slack < $group_worst($key)} {
    set group_worst($key) $slack
  }
}
close $channel

set endpoints 0
foreach key [array names group_count] {
  incr endpoints $group_count($key)
}
if {$endpoints >= $opt(paths)} {
  puts "synth: the list of failing endpoints is cut at $opt(paths); raise paths="
}

set rows {}
foreach key [array names group_count] {
  lappend rows [list {*}$key $group_count($key) $group_worst($key)]
}
set channel [open $out/setup_groups.txt w]
puts $channel [format "%-12s %9s %9s  %s -> %s" instance endpoints worst start end]
foreach row [lsort -real -index 4 $rows] {
  lassign $row instance start end count worst
  puts $channel [format "%-12s %9d %9.1f  %s -> %s" $instance $count $worst $start $end]
}
close $channel
puts "synth: $endpoints failing endpoints in [llength $rows] groups, $out/setup_groups.txt"
puts "synth: reports in $out"
