pedestal_TOP = dky_pedestal_tracker
pedestal_SV = rtl/dky_pkg.sv rtl/wrappers/dky_clock_gate.sv rtl/dky_pedestal_tracker.sv \
  rtl/checkers/dky_clock_gate_checker.sv rtl/checkers/dky_pedestal_tracker_checker.sv
pedestal_CPP = dv/unit/pedestal/pedestal_test.cpp
