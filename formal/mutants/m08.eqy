[gold]
read_slang gold/rtl/dky_pkg.sv gold/rtl/wrappers/dky_crc32_step.sv gold/rtl/dky_link_packer.sv gold/rtl/dky_link_framer.sv --top dky_link_framer
prep -flatten -top dky_link_framer

[gate]
read_slang gate/rtl/dky_pkg.sv gate/rtl/wrappers/dky_crc32_step.sv gate/rtl/dky_link_packer.sv gate/rtl/dky_link_framer.sv --top dky_link_framer
prep -flatten -top dky_link_framer

# Registers and ports only, so that each partition is the next-state cone of
# one register and the idle push meets its zero data inside one cone
[match dky_link_framer]
nodefault
gold-match clk
gold-match rst_n
gold-match test_mode
gold-match dr_lf_*
gold-match lf_*
gold-match cfg_lf_*
gold-match link_*
gold-match *_q

[strategy sby]
use sby
engine abc pdr
