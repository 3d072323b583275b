# NETLIST TESTS
# make netlist-test runs the netlist of make synth in poppy, outside CI: one top-level test of
# the default harness against the model, and the reset bench from unknown state
NETLIST_DIR = $(or $(BUILD_DIR),build)/netlist
NETLIST = $(SYNTH_DIR)/$(TOP).v
NETLIST_SIM = $(NETLIST_DIR)/sim/V$(TOP)
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS = $(addprefix $(NETLIST_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v \
  INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
NETLIST_MACROS = rtl/wrappers/macros/fakeram7_256x32.sv rtl/wrappers/macros/fakeram7_2048x39.sv
NETLIST_RESET_BENCH = dv/netlist/dky_netlist_reset_tb.sv
NETLIST_TEST ?= e2e_basic
NETLIST_SEED ?= 1
NETLIST_RESET_CYCLES ?= 220
NETLIST_TIME = /usr/bin/time -f "%e s elapsed, %U s user, %M kB peak"

# The cell models have specify blocks and primitive tables: the traffic run builds them
# in two states without timing, the reset run simulates them in four states with -nospecify
NETLIST_VERILATE_FLAGS = --cc --exe --build --build-jobs $(JOBS) --x-initial unique --x-assign unique \
  -Wno-fatal $(OPT_FLAGS)
NETLIST_SIM_FLAGS = -nospecify --timescale 1ns/1ps

.PHONY: netlist-test netlist-traffic netlist-reset netlist-check
netlist-check: $(NETLIST)
	@for file in $(NETLIST_CELLS); do \
	  test -s $$file || { echo "netlist-test: no cell model $$file"; exit 1; }; done

$(NETLIST):
	@echo "netlist-test: no netlist $@; run make synth first"; exit 1

# Rebuilt when the netlist or the harness changes, not for each run
$(NETLIST_SIM): $(NETLIST) $(NETLIST_MACROS) $(HARNESS_CPP) $(wildcard dv/*/*.h) | netlist-check
	@mkdir -p $(@D)
	$(NETLIST_TIME) -o $(NETLIST_DIR)/sim_build.time $(SIM_VERILATE) $(NETLIST_VERILATE_FLAGS) \
	  --top-module $(TOP) -Mdir $(@D) $(HARNESS_INCLUDE) $(NETLIST_CELLS) $(NETLIST_MACROS) \
	  $(NETLIST) $(HARNESS_CPP) > $(NETLIST_DIR)/sim_build.log 2>&1 || \
	  { tail -n 20 $(NETLIST_DIR)/sim_build.log; exit 1; }
	@echo "netlist build: $$(cat $(NETLIST_DIR)/sim_build.time)"

netlist-traffic: $(NETLIST_SIM)
	@log=$(NETLIST_DIR)/$(NETLIST_TEST).log; \
	$(NETLIST_TIME) -o $(NETLIST_DIR)/$(NETLIST_TEST).time $(NETLIST_SIM) +test=$(NETLIST_TEST) \
	  +seed=$(NETLIST_SEED) $(RUN_FLAGS) > $$log 2>&1; status=$$?; \
	tail -n 3 $$log; echo "netlist $(NETLIST_TEST): $$(cat $(NETLIST_DIR)/$(NETLIST_TEST).time)"; \
	[ $$status -eq 0 ] && grep -qw PASS $$log && ! grep -qw FAIL $$log || \
	  { echo "netlist-test: $(NETLIST_TEST) failed ($$log)"; exit 1; }

netlist-reset: netlist-check
	@mkdir -p $(NETLIST_DIR)
	@log=$(NETLIST_DIR)/reset.log; \
	$(NETLIST_TIME) -o $(NETLIST_DIR)/reset.time $(SIM_FOUR_STATE) $(NETLIST_SIM_FLAGS) $(NETLIST_CELLS) \
	  $(NETLIST_MACROS) $(NETLIST) $(NETLIST_RESET_BENCH) --top dky_netlist_reset_tb \
	  +cycles=$(NETLIST_RESET_CYCLES) > $$log 2>&1; status=$$?; \
	grep -E 'netlist reset|Error|ERROR' $$log | head -n 25; \
	echo "netlist reset: $$(cat $(NETLIST_DIR)/reset.time)"; \
	[ $$status -eq 0 ] && grep -q '^PASS netlist reset' $$log || \
	  { echo "netlist-test: reset from unknown state failed ($$log)"; exit 1; }

netlist-test:
	@$(MAKE) --no-print-directory netlist-traffic
	@$(MAKE) --no-print-directory netlist-reset
