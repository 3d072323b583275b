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

# Setup keeps 50 ps for jitter and for the wires that routing adds after the repairs. Hold is
# checked on one edge, so jitter does not count there. Its 20 ps cover the variation between
# the launch and capture branches of a tree, which the flow does not derate (about a tenth
# of a 150 ps tree), and the skew that the top level leaves between the trees of two units.
set_clock_uncertainty -setup 50 [get_clocks clk]
set hold_uncertainty 20
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# PORT CLASSES
# Maximum delays are fractions of the period, by port class, and minimum delays are in ps. A
# unit port is named source_destination_meaning, so an input is classed by the unit that drives
# it and an output by the unit that loads it. The first class whose pattern matches a port name
# sets its delays.
#
# Port delays count from the clock edge as a flop of the neighbouring unit sees it. The top
# level is taken to balance the unit trees, so that a neighbour's flops see the edge when this
# unit's own flops do and a path across a unit boundary is timed as one inside a unit. Until the
# tree is built the clock is ideal on both sides. Once it is built, the flow refers every input
# delay to the clock pin of this unit's earliest register and every output delay to that of its
# latest one, so that the ports follow the tree at each corner (post_cts.tcl).
set flop_output_min 45
set input_classes {
  {^(adc_strobe|fcmd_\w+|apb_p\w+|link_ready|adc_sample)}  0.4  0
  {^edge_(left|right)_in}                                 0.6  0
  {^pl_\w+_(capture|realign|strobe_ok|phase_error)$}       0.35 flop
  {^(pz_flush|hf_flush)$}                                  0.35 flop
  {^(pt_upd|pt_rd|hf_in|pz_hist|hf_hist)_|^(pt|hf)_rb_slot$} 0.15 flop
  {^lane_hist_xing}                                        0.25 flop
  {^hist_lane_(upd_(y|prime|restart|start|saturated|masked)|(prime|restart)_drop|(load|restart|start)_cut)} 0.85 flop
  {^pl_}                                                   0.15 flop
  {^cfg_}                                                  0.25 flop
  {.}                                                      0.4  flop
}
set output_classes {
  {^hist_lane_(upd_(y|prime|restart|start|saturated|masked)|(prime|restart)_drop|(load|restart|start)_cut)} 0.15 load
  {^lane_hist_xing}                                     0.75 load
  {^pl_\w+_(capture|realign|strobe_ok|phase_error)$}    0.65 load
  {^(apb_p\w+|(link|tp)_(data|valid|last|first)|cal_inject|alarm)}  0.4  0
  {^edge_(left|right)_out}                              0.4  0
  {.}                                                   0.4  load
}

# Top-level ports keep the delays of the chip's own constraints, with a minimum of 0 against
# the clock of their neighbour. Edge bits are sampled at phase 5, so a board path of up to one
# cycle is allowed in each direction.
#
# The phase lock registers adc_strobe and the fast commands as they enter the block, and drives
# its phase, lock, start and command signals from its own flops, so only the clock-to-output
# time and the wire across the die come before them (0.15). Its capture, realign, strobe and
# phase-error signals are decoded from the registered strobe and the phase counter, after that
# and up to 0.2 of the phase lock's own logic (0.35), and the phase lock's outputs are held to
# the same figure. Each unit takes them under its own name (pl_ic_capture, pl_st_strobe_ok,
# pl_mon_realign), so the class goes by the meaning at the end of the name. Configuration
# values leave their registers through a majority voter or an address decode (0.25).
#
# Inside a lane the realign signal of the phase lock also reaches the filter and hit finder as
# their flush inputs, so those take its class (0.35). The pt_upd,
# pt_rd, hf_in, pz_hist and hf_hist inputs of the lane units are driven straight by flops of the
# filter, the hit finder or the lane itself, and the two readback slot inputs by the bank's
# request register, so these take the class of a flop output (0.15).
#
# A few lane ports split the period by what lies on each side. The crossing count leaves the
# lane through a four-bit increment by the phase lock's start, so the lane has 0.25 of the
# period for it and the history the rest. The history's dropped prime and return bits, the
# sample fields of its update read and its cut bits (load, return and start) reach the lane's
# registers through one gate, so the history has 0.85 for them and the lane the rest. The
# dropped and cut bits are formed from the phase lock's realign signal (0.35) in the history's
# own cycle.
#
# Every other unit output leaves a flop through at most a select, a decode or a small compare,
# and takes up to 0.4 of the period with the wire. A unit input driven by another unit has the
# clock-to-output time of a flop at the fast corner as its minimum delay (flop, 45 ps; the
# routed monitor's reset flops have 43 ps). A unit output holds its value for that time after
# the edge, the minimum that the loading unit takes (load). Its own hold uncertainty is counted
# in it, so the output check asks for 25 ps beyond the uncertainty and the two checks of a
# boundary add up to one path with one uncertainty.
proc port_delays {command ports classes} {
  global clk_period flop_output_min hold_uncertainty
  foreach port $ports {
    set name [get_property $port full_name]
    if {$name in {clk rst_n test_mode} || [string match *_clk $name]} {
      continue
    }
    foreach {pattern max_fraction min_delay} $classes {
      if {[regexp $pattern $name]} {
        if {$min_delay eq "flop"} {
          set min_delay $flop_output_min
        } elseif {$min_delay eq "load"} {
          set min_delay [expr {$hold_uncertainty - $flop_output_min}]
        }
        $command -clock clk -max [expr {$clk_period * $max_fraction}] $port
        $command -clock clk -min $min_delay $port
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
