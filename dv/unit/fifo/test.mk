fifo_TOP = dky_fifo
fifo_SV = rtl/wrappers/dky_fifo.sv rtl/checkers/dky_fifo_checker.sv
fifo_CPP = dv/unit/fifo/fifo_test.cpp
fifo_FLAGS = -GWIDTH=12 -GDEPTH=5
