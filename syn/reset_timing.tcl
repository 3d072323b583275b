# The unit reset comes from the flop of the top-level reset synchroniser. Until placement its net
# is a single unbuffered wire to every flop, so it is given its delay only now, before the clock
# tree is built, and its recovery and removal are timed from here on. Its minimum is the
# clock-to-output time of that flop at the fast corner.
set clk_period [get_property [get_clocks clk] period]
set_input_delay -clock clk -max [expr {$clk_period * 0.15}] [get_ports rst_n]
set_input_delay -clock clk -min 45 [get_ports rst_n]
