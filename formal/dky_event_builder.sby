[tasks]
depth2
depth4

[options]
mode prove
depth 3
timeout 1800

[engines]
smtbmc yices

[script]
depth2: read_slang --top dky_event_builder_formal -G EVENT_DEPTH=2 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_event_builder_lane.sv dky_event_builder.sv dky_event_builder_formal.sv
depth4: read_slang --top dky_event_builder_formal -G EVENT_DEPTH=4 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_event_builder_lane.sv dky_event_builder.sv dky_event_builder_formal.sv
prep -top dky_event_builder_formal

[files]
rtl/dky_pkg.sv
rtl/wrappers/dky_fifo.sv
formal/dky_clock_gate_open.sv
rtl/dky_event_builder_lane.sv
rtl/dky_event_builder.sv
formal/dky_event_builder_formal.sv
