secded_TOP = secded_bench
secded_SV = rtl/wrappers/dky_secded_pkg.sv rtl/wrappers/dky_secded_enc.sv \
  rtl/wrappers/dky_secded_dec.sv rtl/wrappers/dky_secded72_enc.sv \
  rtl/wrappers/dky_secded72_dec.sv rtl/wrappers/dky_secded20_enc.sv \
  rtl/wrappers/dky_secded20_dec.sv rtl/checkers/dky_secded_enc_checker.sv \
  rtl/checkers/dky_secded_dec_checker.sv dv/unit/secded/secded_bench.sv
secded_CPP = dv/unit/secded/secded_test.cpp
