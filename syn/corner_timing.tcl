# Timing and power of a routed unit at each corner, from its final netlist and parasitics

# DESIGN
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(CORNER_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(LAYOUT_NETLIST)
link_design $::env(LAYOUT_TOP)
read_sdc $::env(LAYOUT_SDC)
read_spef $::env(LAYOUT_SPEF)

# FIGURES
# One line a figure, read by pnr_report.py
set out [open $::env(LAYOUT_TIMING) w]
foreach corner {WC BC} {
  foreach {check kind} {setup max hold min} {
    puts $out [format "%s %s worst %.2f total %.2f" $check $corner \
      [worst_slack -corner $corner -$kind] [total_negative_slack -corner $corner -$kind]]
  }
}
puts $out [format "drive slew %d capacitance %d" [sta::max_slew_violation_count] \
  [sta::max_capacitance_violation_count]]

# Clock gates drive the clock of the flops behind them, so their output slew is listed alone
set gates 0
set gate_slew 0.0
foreach cell [get_cells -quiet -filter "ref_name =~ ICG*" *] {
  incr gates
  foreach pin [get_pins -of_objects $cell -filter "direction == output"] {
    set gate_slew [expr {max($gate_slew, [get_property $pin slew_max])}]
  }
}
puts $out [format "gates %d worst slew %.1f" $gates $gate_slew]
close $out
report_check_types -max_slew -max_capacitance -violators > $::env(LAYOUT_TIMING).drive

# Power with the default activity of the inputs
foreach corner {WC BC} {
  report_power -corner $corner -digits 6 > $::env(LAYOUT_TIMING).power_$corner
}

# Register clock latencies, and the clock latency and worst hold slack of each memory's inputs
foreach corner {WC BC} {
  report_clock_latency -clocks clk -scenes $corner -digits 1 > $::env(LAYOUT_TIMING).clock_$corner
}
set macros [get_cells -quiet -filter "ref_name =~ fakeram*" *]
if {[llength $macros] > 0} {
  set out [open $::env(LAYOUT_TIMING).macros w]
  foreach macro $macros {
    set inputs [get_pins -of_objects $macro -filter "direction == input && name != clk"]
    set line [get_full_name $macro]
    foreach corner {WC BC} {
      set path [lindex [find_timing_paths -path_delay min -corner $corner -to $inputs] 0]
      set clock_latency [sta::time_sta_ui [$path target_clk_delay]]
      append line [format " %s clock %.1f hold %.1f at %s" $corner $clock_latency \
        [sta::time_sta_ui [$path slack]] [get_full_name [$path pin]]]
    }
    puts $out $line
  }
  close $out
}
