# CLOCK
set clk_period 2272
# The staged configuration copies take gated clocks, which are the same clock. A gated clock
# that leaves a unit for its submodules is an output and no source.
set clock_ports {}
foreach port [get_ports -quiet {clk *_clk}] {
  if {[get_property $port direction] eq "input"} {
    lappend clock_ports $port
  }
}
create_clock -name clk -period $clk_period $clock_ports
set_clock_uncertainty 50 [get_clocks clk]

# PORT CLASSES
# Port delays are fractions of the period, by port class. A unit port is named
# source_destination_meaning, so an input is classed by the unit that drives it and an output by
# the unit that loads it. The first class whose pattern matches a port name sets its maximum and
# minimum delay.
set input_classes {
  {^(adc_strobe|fcmd_\w+|apb_p\w+|link_ready|adc_sample)}  0.4  0
  {^edge_(left|right)_in}                                 0.6  0
  {^pl_(all_capture|nk_capture|tt_strobe_ok|all_realign|cfg_phase_error)} 0.6 0.02
  {^(pl_lane_realign|pl_hist_realign|pl_bank_realign|pz_flush|hf_flush)$}  0.6  0.02
  {^(pt_upd|pt_rd|hf_in|pz_hist|hf_hist)_|^(pt|hf)_rb_slot$} 0.15 0.02
  {^lane_hist_xing}                                        0.25 0.02
  {^hist_lane_(upd_(y|prime|saturated|masked)|prime_drop)} 0.85 0.02
  {^pl_}                                                   0.15 0.02
  {^cfg_}                                                  0.25 0.02
  {.}                                                      0.4  0.02
}
set output_classes {
  {^hist_lane_(upd_(y|prime|saturated|masked)|prime_drop)} 0.15 -0.02
  {^lane_hist_xing}                                     0.75 -0.02
  {^(apb_p\w+|link_(data|valid|last)|cal_inject|alarm)}  0.4  0
  {^edge_(left|right)_out}                              0.4  0
  {.}                                                   0.4  -0.02
}

# Top-level ports keep the classes of the chip's own constraints. Edge bits are sampled at
# phase 5, so a board path of up to one cycle is allowed in each direction.
#
# The phase lock drives its phase, lock and start signals from its own flops, so only the
# clock-to-output time and the wire across the die come before them (0.15). Its capture,
# realign, strobe and phase-error signals are decoded from adc_strobe in the same cycle, after
# the 0.4 of the chip input and up to 0.2 of the phase lock's own logic (0.6). Configuration
# values leave their registers through a majority voter or an address decode (0.25).
#
# Inside a lane the realign signal of the phase lock reaches the filter, hit finder, history and
# channel bank under their own port names, so those ports take its class (0.6). The pt_upd,
# pt_rd, hf_in, pz_hist and hf_hist inputs of the lane units are driven straight by flops of the
# filter, the hit finder or the lane itself, and the two readback slot inputs by the bank's
# request register, so these take the class of a flop output (0.15).
#
# A few lane ports split the period by what lies on each side. The crossing count leaves the
# lane through a four-bit increment by the phase lock's start, so the lane has 0.25 of the
# period for it and the history the rest. The history's dropped-prime bits and the sample fields
# of its update read reach the lane's registers through one gate, so the history has 0.85 for
# them and the lane the rest.
#
# Every other unit output leaves a flop through at most a select, a decode or a small compare,
# and takes up to 0.4 of the period with the wire. The minimum input delay is the
# clock-to-output time of a flop at the fast corner.
#
# A unit output feeds a flop of its load through logic of up to 0.4 of the period. The negative
# minimum keeps an output 45 ps past the edge, for the hold time of the load flop and the skew
# between the clock trees of two units.
proc port_delays {command ports classes} {
  global clk_period
  foreach port $ports {
    set name [get_property $port full_name]
    if {$name in {clk rst_n test_mode} || [string match *_clk $name]} {
      continue
    }
    foreach {pattern max_fraction min_fraction} $classes {
      if {[regexp $pattern $name]} {
        $command -clock clk -max [expr {$clk_period * $max_fraction}] $port
        $command -clock clk -min [expr {$clk_period * $min_fraction}] $port
        break
      }
    }
  }
}
port_delays set_input_delay [all_inputs] $input_classes
port_delays set_output_delay [all_outputs] $output_classes

# RESET AND TEST
# The reset comes from the synchroniser flop of the top level and is timed from clock tree
# synthesis on, once its net is buffered. test_mode is held static in operation.
set test_ports [get_ports -quiet test_mode]
if {[llength $test_ports] > 0} {
  set_false_path -from $test_ports
}

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2 [all_outputs]
