crc32_TOP = dky_crc32_step
crc32_SV = rtl/wrappers/dky_crc32_step.sv rtl/checkers/dky_crc32_step_checker.sv
crc32_CPP = dv/unit/crc32/crc32_test.cpp
crc32_RUN = $(crc32_BIN) | $(PYTHON) dv/unit/crc32/compare_zlib.py
