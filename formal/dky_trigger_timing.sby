[tasks]
depth2
depth4_id
depth4_bcid
depth4_orbit
depth4_rest

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
depth2: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=2 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
depth4_id: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=4 -G QUEUE_FIELDS=1 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
depth4_bcid: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=4 -G QUEUE_FIELDS=2 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
depth4_orbit: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=4 -G QUEUE_FIELDS=4 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
depth4_rest: read_slang --top dky_trigger_timing_formal -G ACCEPT_DEPTH=4 -G QUEUE_FIELDS=120 dky_pkg.sv dky_fifo.sv dky_clock_gate_open.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
prep -top dky_trigger_timing_formal

[files]
rtl/dky_pkg.sv
rtl/wrappers/dky_fifo.sv
formal/dky_clock_gate_open.sv
rtl/dky_trigger_timing.sv
formal/dky_trigger_timing_formal.sv
