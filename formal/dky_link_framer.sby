[tasks]
order32
order100
order128

[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
order32: read_slang --top dky_link_framer_formal -G NUM_CHANNELS=32 dky_pkg.sv dky_clock_gate_open.sv dky_crc32_step.sv dky_link_packer.sv dky_link_walker.sv dky_link_framer.sv dky_link_framer_formal.sv
order100: read_slang --top dky_link_framer_formal -G NUM_CHANNELS=100 dky_pkg.sv dky_clock_gate_open.sv dky_crc32_step.sv dky_link_packer.sv dky_link_walker.sv dky_link_framer.sv dky_link_framer_formal.sv
order128: read_slang --top dky_link_framer_formal -G NUM_CHANNELS=128 dky_pkg.sv dky_clock_gate_open.sv dky_crc32_step.sv dky_link_packer.sv dky_link_walker.sv dky_link_framer.sv dky_link_framer_formal.sv
prep -top dky_link_framer_formal

[files]
rtl/dky_pkg.sv
formal/dky_clock_gate_open.sv
rtl/wrappers/dky_crc32_step.sv
rtl/dky_link_packer.sv
rtl/dky_link_walker.sv
rtl/dky_link_framer.sv
formal/dky_link_framer_formal.sv
