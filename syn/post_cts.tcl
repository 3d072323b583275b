# PORT DELAYS
# The port delays of the SDC count from an ideal clock edge. Now that the tree is built, each is
# referred to the clock pin of a register of this unit, which stands for a flop of the
# neighbouring unit with a tree like this one, and follows the tree at every corner. An input
# counts from the register that sees the clock first at BC and an output from the one that
# sees it last, which is the worse case for hold at each end.
sta::redirect_string_begin
report_clock_latency -clocks clk -scenes BC -digits 1
set report [sta::redirect_string_end]
set register_pins [regexp -all -inline -line {network latency (\S+)$} $report]
if {[llength $register_pins] < 4} {
  error "no register latency of clk at BC"
}
set early_pin [get_pins [lindex $register_pins 1]]
set late_pin [get_pins [lindex $register_pins 3]]

set constraints [file join $::env(RESULTS_DIR) 4_1_port_delays.sdc]
write_sdc $constraints
set channel [open $constraints]
set lines [split [read $channel] "\n"]
close $channel
set delays {}
set pattern {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk\}\] -(min|max) -add_delay \[get_ports \{(.*)\}\]$}
foreach line $lines {
  if {[regexp $pattern $line -> direction delay kind port]} {
    lappend delays $direction $delay $kind $port
  } elseif {[regexp {^set_(input|output)_delay } $line]} {
    error "port delay not understood: $line"
  }
}
foreach {direction delay kind port} $delays {
  unset_${direction}_delay -clock clk -$kind [get_ports $port]
}
foreach {direction delay kind port} $delays {
  set pin [expr {$direction eq "input" ? $early_pin : $late_pin}]
  set_${direction}_delay -clock clk -reference_pin $pin -$kind -add_delay $delay [get_ports $port]
}
puts "port delays: [expr {[llength $delays] / 4}] referred to [get_full_name $early_pin]\
  (inputs) and [get_full_name $late_pin] (outputs)"
report_clock_latency -clocks clk -digits 1

# REPAIR
# The flow's repair after the tree is skipped, so that it sees the port delays above, and runs
# here without its cap of 20% new buffers. Small units with many ports reach that cap, because
# every port path that meets the hold uncertainty and the minimum port delays may need padding.
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
