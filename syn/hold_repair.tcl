# Hold is repaired again after clock tree synthesis without the flow's cap of 20% new buffers.
# Small units with many ports reach that cap, because every input and output path that meets
# the 50 ps uncertainty and the minimum port delays needs padding.
set hold_margin [expr {[info exists ::env(HOLD_SLACK_MARGIN)] ? $::env(HOLD_SLACK_MARGIN) : 0}]
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 100
detailed_placement
