[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang --top dky_secded_formal dky_secded_pkg.sv dky_secded_enc.sv dky_secded_dec.sv dky_secded72_enc.sv dky_secded72_dec.sv dky_secded20_enc.sv dky_secded20_dec.sv dky_secded_formal.sv
prep -top dky_secded_formal

[files]
rtl/wrappers/dky_secded_pkg.sv
rtl/wrappers/dky_secded_enc.sv
rtl/wrappers/dky_secded_dec.sv
rtl/wrappers/dky_secded72_enc.sv
rtl/wrappers/dky_secded72_dec.sv
rtl/wrappers/dky_secded20_enc.sv
rtl/wrappers/dky_secded20_dec.sv
formal/dky_secded_formal.sv
