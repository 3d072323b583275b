[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --top dky_trigger_timing_formal dky_pkg.sv dky_fifo.sv dky_trigger_timing.sv dky_trigger_timing_formal.sv
prep -top dky_trigger_timing_formal

[files]
rtl/dky_pkg.sv
rtl/wrappers/dky_fifo.sv
rtl/dky_trigger_timing.sv
formal/dky_trigger_timing_formal.sv
