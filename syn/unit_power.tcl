# Routed power of one unit at the slow corner, once for each activity file of its instances

# DESIGN
foreach lib $::env(UNIT_LIBS) {
  read_liberty $lib
}
read_verilog $::env(UNIT_NETLIST)
link_design $::env(UNIT_TOP)
read_sdc $::env(UNIT_SDC)
read_spef $::env(UNIT_SPEF)

# The activity files count time in ps, one clock period to a cycle
set period [get_property [get_clocks clk] period]
if {abs($period - $::env(UNIT_PERIOD)) > 0.001} {
  error "clock period $period, activity written for $::env(UNIT_PERIOD)"
}
set cell_count [llength [get_cells *]]
set net_count [llength [get_nets *]]

# INSTANCES
# Every file annotates the same pins, so each one replaces the one before
foreach activity $::env(UNIT_ACTIVITY) prefix $::env(UNIT_REPORT) {
  read_saif -scope $::env(UNIT_TOP) $activity

  set channel [open $prefix.annotation.txt w]
  puts $channel "cells $cell_count"
  puts $channel "nets $net_count"
  close $channel
  sta::redirect_file_append_begin $prefix.annotation.txt
  report_activity_annotation
  sta::redirect_file_end

  report_power -digits 6 > $prefix.design.txt
}
