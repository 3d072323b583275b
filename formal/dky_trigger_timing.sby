[tasks]
depth2
depth4
depth16

[options]
mode prove
depth 3
timeout 1800

[engines]
smtbmc yices

[script]
depth2: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=2 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
depth4: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=4 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
depth16: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=16 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
prep -top dky_trigger_timing_formal

[files]
rtl/dky_pkg.sv
rtl/wrappers/dky_fifo.sv
formal/dky_clock_gate_open.sv
rtl/dky_trigger_timing.sv
formal/dky_trigger_timing_formal.sv
