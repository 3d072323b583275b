pz_filter_TOP = dky_pz_filter
pz_filter_SV = rtl/dky_pkg.sv rtl/wrappers/dky_clock_gate.sv rtl/dky_pz_filter.sv \
  rtl/checkers/dky_clock_gate_checker.sv rtl/checkers/dky_pz_filter_checker.sv
pz_filter_CPP = dv/unit/pz_filter/pz_filter_test.cpp
pz_filter_RUN = $(pz_filter_BIN) | $(PYTHON) dv/unit/pz_filter/compare_lfilter.py
