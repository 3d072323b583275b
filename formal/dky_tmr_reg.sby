[options]
mode prove
timeout 1800

[engines]
abc pdr

[script]
read_slang --top dky_tmr_reg_formal dky_tmr_reg.sv dky_tmr_reg_formal.sv
prep -top dky_tmr_reg_formal

[files]
rtl/wrappers/dky_tmr_reg.sv
formal/dky_tmr_reg_formal.sv
