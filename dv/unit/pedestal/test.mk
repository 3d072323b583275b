pedestal_TOP = dky_pedestal_tracker
pedestal_SV = rtl/dky_pkg.sv rtl/dky_pedestal_tracker.sv \
  rtl/checkers/dky_pedestal_tracker_checker.sv
pedestal_CPP = dv/unit/pedestal/pedestal_test.cpp
