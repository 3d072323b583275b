# Power of the synthesized netlist with the activity of each simulation run

# DESIGN
foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design $::env(POWER_TOP)
read_sdc $::env(POWER_SDC)

# The activity files count time in ps, one clock period to a cycle
set period [get_property [get_clocks clk] period]
if {abs($period - $::env(POWER_PERIOD)) > 0.001} {
  error "clock period $period, activity written for $::env(POWER_PERIOD)"
}
set cells [get_cells *]
set cell_count [llength $cells]
set net_count [llength [get_nets *]]

# RUNS
# Every run annotates the same pins, so each activity file replaces the one before
foreach activity $::env(POWER_ACTIVITY) prefix $::env(POWER_REPORT) {
  read_saif -scope $::env(POWER_TOP) $activity

  set channel [open $prefix.annotation.txt w]
  puts $channel "cells $cell_count"
  puts $channel "nets $net_count"
  close $channel
  sta::redirect_file_append_begin $prefix.annotation.txt
  report_activity_annotation
  sta::redirect_file_end

  report_power -digits 6 > $prefix.design.txt
  report_power -instances $cells -digits 6 > $prefix.instances.txt
}
