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

# A unit is the first u_ instance on the path; lanes, the framer and the configuration
# registers are split into their own sub-units, and copies of a unit are summed. The
# instance path of the unit is kept to count its copies.
set split_units {u_lane u_link_framer u_cfg_regs}

proc unit_and_instance {name} {
  global split_units
  set base [regsub {\$.*} $name {}]
  set spans {}
  foreach {whole unit} [regexp -all -inline -indices {(?:^|[./])(u_\w+)} $base] {
    lappend spans $unit
  }
  if {[llength $spans] == 0} {
    return [list top top]
  }
  set names [lmap span $spans {string range $base {*}$span}]
  set depth 0
  if {[lindex $names 0] in $split_units && [llength $names] > 1
      && ![string match u_clock_gate* [lindex $names 1]]} {
    set depth 1
  }
  set unit [join [lrange $names 0 $depth] .]
  return [list $unit [string range $base 0 [lindex $spans $depth 1]]]
}

proc unit_of {name} {
  return [lindex [unit_and_instance $name] 0]
}

foreach line [read_lines $out_dir/cells.txt] {
  if {[regexp {^\s*(\d+)\s+([\d.]+)\s+(\w+)$} $line -> count cell_area cell] && $count > 0} {
    set area_of($cell) [expr {$cell_area / $count}]
  }
}

set instances {}
set channel [open $out_dir/$top.v]
while {[gets $channel line] >= 0} {
  if {[string index $line end] ne "(" || ![regexp {^\s*(\w+)\s+\\?(\S+)\s*\($} $line -> cell name]
      || ![info exists area_of($cell)]} {
    continue
  }
  set prefix [regsub {[^./]*$} $name {}]
  if {![info exists unit_at($prefix)]} {
    lassign [unit_and_instance $name] unit_at($prefix) instance
    dict set instances $unit_at($prefix) $instance 1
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

# UNIT TABLE
# Flops, cells and area by unit, in total and per copy
set table [open $out_dir/units.txt w]
puts $table [format "%-26s %6s %8s %10s %8s %8s %10s %8s" unit copies cells "area um2" flops \
  "cells/1" "area/1" "flops/1"]
set sum_cells 0
set sum_area 0.0
set sum_flops 0
foreach unit [lsort [array names area]] {
  set copies [expr {[dict exists $instances $unit] ? [dict size [dict get $instances $unit]] : 1}]
  puts $table [format "%-26s %6d %8d %10.0f %8d %8d %10.1f %8d" $unit $copies $cells($unit) \
    $area($unit) $flops($unit) [expr {$cells($unit) / $copies}] [expr {$area($unit) / $copies}] \
    [expr {$flops($unit) / $copies}]]
  incr sum_cells $cells($unit)
  set sum_area [expr {$sum_area + $area($unit)}]
  incr sum_flops $flops($unit)
}
puts $table [format "%-26s %6s %8d %10.0f %8d" total "" $sum_cells $sum_area $sum_flops]
close $table
