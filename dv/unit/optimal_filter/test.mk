optimal_filter_TOP = dky_optimal_filter
optimal_filter_SV = rtl/dky_pkg.sv rtl/wrappers/dky_clock_gate.sv rtl/dky_optimal_filter.sv \
  rtl/checkers/dky_clock_gate_checker.sv rtl/checkers/dky_optimal_filter_checker.sv
optimal_filter_CPP = dv/unit/optimal_filter/optimal_filter_test.cpp
optimal_filter_FLAGS = -GNUM_CHANNELS=128 -CFLAGS -DOF_CHANNELS=128
