# Hold is repaired again after clock tree synthesis without the flow's cap of 20% new buffers.
# Small units with many ports reach that cap, because every input and output path that meets
# the 50 ps uncertainty and the minimum port delays needs padding.
repair_timing -hold -max_buffer_percent 100
detailed_placement
