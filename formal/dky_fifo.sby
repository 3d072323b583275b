[tasks]
depth4
depth16

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc yices

[script]
depth4: read_slang --top dky_fifo_formal -G WIDTH=4 -G DEPTH=4 dky_fifo.sv dky_fifo_formal.sv
depth16: read_slang --top dky_fifo_formal -G WIDTH=4 -G DEPTH=16 dky_fifo.sv dky_fifo_formal.sv
prep -top dky_fifo_formal

[files]
rtl/wrappers/dky_fifo.sv
formal/dky_fifo_formal.sv
