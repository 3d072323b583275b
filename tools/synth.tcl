# SETTINGS
set out_dir $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set_thread_count $::env(SYNTH_THREADS)
set_memory_limit $::env(SYNTH_MEM_MAX_BITS)

# LIBRARIES
# Standard cells come first, so their units hold, and the macros last
read_liberty -dont_use $::env(SYNTH_DONT_USE) [concat $::env(SYNTH_LIBS) $::env(SYNTH_MACRO_LIBS)]

# SOURCES
# A file list holds source paths, // comments and -G parameters of the top
set sources {}
foreach list_file $::env(SYNTH_LISTS) {
  set channel [open $list_file]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {//.*} $line {}]]
    if {[regexp {^-G(\w+)=(\S+)$} $line -> name value]} {
      read_rtl -parameter $name=$value
    } elseif {$line ne ""} {
      lappend sources $line
    }
  }
  close $channel
}
read_rtl -top $top {*}$sources

# Logic is optimised across module borders and then given back to its modules, and content
# names begin with the module path, so every cell of the flat netlist names its unit
set_keep_hierarchy -all -across
link_design $top
read_sdc $::env(SYNTH_SDC)

# BUILD
synthesize -effort $::env(SYNTH_EFFORT) -content_names
write_netlist -flat $out_dir/$top.v
write_register_record -flat $out_dir/registers.txt

# REPORTS
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/ends.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt

# The latency buffer drives all its macros from one address, which layout has to buffer
report_checks -path_count 24 -to [get_pins -hierarchical *u_ram/addr_in*] > $out_dir/macro_paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.txt

# SUMMARY
proc read_lines {file} {
  set channel [open $file]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

# A unit is the first u_ instance on the path; lanes are summed over their copies down to
# their own sub-units
proc unit_of {name} {
  set units [regexp -all -inline {(?:^|[./])(u_\w+)} [regsub {\$.*} $name {}]]
  set units [lmap {match unit} $units {set unit}]
  if {[llength $units] == 0} {
    return top
  }
  if {[lindex $units 0] eq "u_lane" && [llength $units] > 1 && [lindex $units 1] ne "u_clock_gate"} {
    return u_lane.[lindex $units 1]
  }
  return [lindex $units 0]
}

foreach line [read_lines $out_dir/cells.txt] {
  if {[regexp {^\s*(\d+)\s+([\d.]+)\s+(\w+)$} $line -> count cell_area cell] && $count > 0} {
    set area_of($cell) [expr {$cell_area / $count}]
  }
}

set channel [open $out_dir/$top.v]
while {[gets $channel line] >= 0} {
  if {[string index $line end] ne "(" || ![regexp {^\s*(\w+)\s+\\?(\S+)\s*\($} $line -> cell name]
      || ![info exists area_of($cell)]} {
    continue
  }
  set prefix [regsub {[^./]*$} $name {}]
  if {![info exists unit_at($prefix)]} {
    set unit_at($prefix) [unit_of $name]
  }
  set unit $unit_at($prefix)
  if {![info exists cells($unit)]} {
    array set cells [list $unit 0]
    array set area [list $unit 0.0]
    array set flops [list $unit 0]
    array set gates [list $unit 0]
    array set gated [list $unit 0]
    array set failing [list $unit 0]
  }
  incr cells($unit)
  set area($unit) [expr {$area($unit) + $area_of($cell)}]
  if {[string match ICG* $cell]} {
    incr gates($unit)
  } elseif {[regexp {^(DFF|DHL|DLL)} $cell]} {
    incr flops($unit)
  }
}
close $channel

foreach line [read_lines $out_dir/registers.txt] {
  set fields [split $line "\t"]
  if {[lindex $fields 1] eq "kept" && [string match "behind the clock gate*" [lindex $fields 5]]} {
    set name [lindex $fields 2]
    set prefix [regsub {[^./]*$} $name {}]
    if {![info exists unit_at($prefix)]} {
      set unit_at($prefix) [unit_of $name]
    }
    if {[info exists gated($unit_at($prefix))]} {
      incr gated($unit_at($prefix))
    }
  }
}

set depth {}
foreach line [read_lines $out_dir/paths.txt] {
  if {[regexp {^Endpoint (\S+),} $line -> endpoint]} {
    dict set depth $endpoint 0
  } elseif {[string match "* -> *" $line] && ![string match "*/CLK -> *" $line]} {
    dict incr depth $endpoint
  }
}

set worst {}
foreach line [read_lines $out_dir/ends.txt] {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack start]} {
    lappend worst [list $endpoint $slack $start]
    set unit [unit_of $endpoint]
    if {[info exists failing($unit)]} {
      incr failing($unit)
    }
  }
}

set results {}
foreach line [read_lines $out_dir/results.txt] {
  if {[regexp {^(cells|area|worst slack|total negative slack) (\S+)$} $line -> name value]} {
    dict set results $name $value
  }
}

set summary [open $out_dir/summary.txt w]
set total_flops 0
set total_gates 0
foreach unit [array names flops] {
  incr total_flops $flops($unit)
  incr total_gates $gates($unit)
}
puts $summary [format "cells %d, flip-flops and latches %d, clock gates %d, area %.0f um2" \
  [dict get $results cells] $total_flops $total_gates [dict get $results area]]
puts $summary [format "worst setup slack %.1f ps, total negative slack %.0f ps, %d failing ends" \
  [dict get $results {worst slack}] [dict get $results {total negative slack}] [llength $worst]]
puts $summary [format "\n%9s %5s  %-26s %s" slack depth unit "start -> end"]
foreach path [lrange $worst 0 9] {
  lassign $path endpoint slack start
  set levels [expr {[dict exists $depth $endpoint] ? [dict get $depth $endpoint] : "-"}]
  puts $summary [format "%9.1f %5s  %-26s %s -> %s" $slack $levels [unit_of $endpoint] $start $endpoint]
}
puts $summary [format "\n%-26s %8s %10s %7s %7s %5s %8s" unit cells "area um2" flops gated gates failing]
foreach unit [lsort -command {apply {{a b} {
  expr {$::area($a) < $::area($b) ? 1 : $::area($a) > $::area($b) ? -1 : 0}}}} [array names area]] {
  puts $summary [format "%-26s %8d %10.0f %7d %7d %5d %8d" $unit $cells($unit) $area($unit) \
    $flops($unit) $gated($unit) $gates($unit) $failing($unit)]
}
close $summary
