# Power of the synthesized netlist with the activity of each simulation run.

# DESIGN
foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# UNITS
# A cell belongs to the first unit named on its path; the lanes are split into the
# channel bank and the rest of the lane
proc unit_of {name} {
  if {[regexp {^g_lane\[\d+\]\.u_lane\.u_channel_bank\.} $name]} {
    return "channel bank"
  }
  if {[regexp {^g_lane\[\d+\]\.u_lane\.} $name]} {
    return "lane"
  }
  foreach {prefix unit} {
    u_neighbor_keep "neighbour keep"
    u_latency_buffer "latency buffer"
    u_event_builder "event builder"
    u_derandomizer "derandomizer"
    u_link_framer "link framer"
    u_cfg_regs "configuration"
    u_apb_regs "configuration"
    u_input_capture "input capture"
    u_trigger_timing "trigger and timing"
    u_phase_lock "trigger and timing"
  } {
    if {[string match "$prefix.*" $name]} {
      return $unit
    }
  }
  return "other"
}

set cells [get_cells *]
set cell_units {}
foreach inst $cells {
  lappend cell_units [unit_of [get_full_name $inst]]
}
set nets [llength [get_nets *]]
set scene [sta::cmd_scene]

# RUNS
# Every run annotates the same pins, so each activity file replaces the one before
foreach activity $::env(POWER_ACTIVITY) report_file $::env(POWER_REPORT) {
  # Flop outputs, gated clocks, macro read ports and input ports come from the run, and
  # the rest of the nets take activity propagated through the cell functions
  set annotated 0
  set channel [open $activity]
  while {[gets $channel line] >= 0} {
    if {$line ne ""} {
      eval $line
      incr annotated
    }
  }
  close $channel
  if {$annotated == 0} {
    error "no activity in $activity"
  }

  set units {}
  foreach inst $cells unit $cell_units {
    set power [sta::instance_power $inst $scene]
    if {[llength $power] != 4} {
      error "unexpected power of [get_full_name $inst]: $power"
    }
    if {![dict exists $units $unit]} {
      dict set units $unit [list 0.0 0.0 0.0 0.0 0]
    }
    lassign [dict get $units $unit] internal switching leakage total count
    lassign $power cell_internal cell_switching cell_leakage cell_total
    dict set units $unit [list [expr {$internal + $cell_internal}] \
      [expr {$switching + $cell_switching}] [expr {$leakage + $cell_leakage}] \
      [expr {$total + $cell_total}] [expr {$count + 1}]]
  }

  set report [open $report_file w]
  puts $report [format "nets %d, annotated from the run %d (%.1f%%), the rest propagated" \
    $nets $annotated [expr {100.0 * $annotated / $nets}]]
  puts $report [format "\n%-20s %8s %12s %12s %12s %12s" unit cells "internal mW" \
    "switching mW" "leakage mW" "total mW"]
  set sum 0.0
  foreach unit [lsort [dict keys $units]] {
    lassign [dict get $units $unit] internal switching leakage total count
    puts $report [format "%-20s %8d %12.3f %12.3f %12.3f %12.3f" $unit $count \
      [expr {$internal * 1e3}] [expr {$switching * 1e3}] [expr {$leakage * 1e3}] \
      [expr {$total * 1e3}]]
    set sum [expr {$sum + $total}]
  }
  puts $report [format "%-20s %8s %12s %12s %12s %12.3f" total "" "" "" "" [expr {$sum * 1e3}]]
  close $report

  report_power > $report_file.design
  report_activity_annotation >> $report_file.design
}
