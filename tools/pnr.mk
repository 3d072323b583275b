# LAYOUT
# make pnr UNIT=NAME synthesizes one unit with gatesyn, lays it out with laypnr under the stock
# flow of syn/config.mk, proves the routed netlist equal to the unit's RTL with eqcheck and
# prints the unit's row of the layout table. make pnr-all does so for every unit of PNR_UNITS.
UNIT ?= dky_phase_lock
PNR_ROOT = $(or $(BUILD_DIR),build)/pnr
PNR_DIR = $(PNR_ROOT)/$(UNIT)
PNR_RESULTS = $(abspath $(PNR_DIR))/results/asap7/$(UNIT)/base
PNR_CORES ?= 3
PNR_TARGET ?= finish
LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
EQCHECK_WALL ?= 1800

PNR_UNITS ?= dky_phase_lock dky_apb_regs dky_commit_ctrl dky_cfg_staged dky_link_walker \
  dky_link_packer dky_self_test dky_monitor dky_cfg_global dky_link_framer dky_trigger_timing \
  dky_neighbor_keep dky_cfg_selftest dky_input_capture dky_cfg_regs dky_event_builder_lane \
  dky_event_builder dky_latency_buffer dky_derandomizer dky_pz_filter dky_pedestal_tracker \
  dky_hit_finder dky_lane_history dky_channel_bank dky_lane dky_trigger_primitive \
  dky_optimal_filter

# A unit's parameters for a reduced size, if any, are -G lines of syn/units/UNIT.f. A unit laid
# out apart from its submodules names them in syn/units/UNIT.boxes: they stay black boxes in
# synthesis, syn/cut_boxes.py turns their pins into ports for the layout, and puts them back
# into the routed netlist for the equivalence check.
PNR_BOXES = $(strip $(shell cat syn/units/$(UNIT).boxes 2>/dev/null))
PNR_BOX_SOURCES = $(foreach box,$(PNR_BOXES),rtl/$(box).sv)
PNR_SYNTH_ENV = SYNTH_OUT=$(PNR_DIR)/synth SYNTH_TOP=$(UNIT) SYNTH_SDC=syn/unit.sdc \
  SYNTH_LISTS="rtl/dky_rtl.f $(wildcard syn/units/$(UNIT).f)" \
  SYNTH_LIBS="$(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS))" \
  SYNTH_MACRO_LIBS="$(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)" \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" SYNTH_THREADS=$(PNR_CORES) SYNTH_EFFORT=$(SYNTH_EFFORT) \
  SYNTH_MEM_MAX_BITS=$(SYNTH_MEM_MAX_BITS) SYNTH_BOXES="$(PNR_BOXES)"

# The flow would synthesize again unless make is told that its synthesis outputs are made.
# laypnr's tree spends up to a tenth of the period on skew unless told otherwise; the units'
# setup has room, and skew between a memory and the flops around it cost thousands of hold
# buffers in the derandomizer, so the tree is built for skew alone.
PNR_CTS_ARGS ?= -max_skew 40 -useful_skew 0
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) UNIT=$(UNIT) WORK_HOME=$(abspath $(PNR_DIR)) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) CTS_ARGS="$(PNR_CTS_ARGS)" \
  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr pnr-synth pnr-flow pnr-timing pnr-eq pnr-report pnr-all
pnr:
	@$(MAKE) --no-print-directory pnr-synth pnr-flow pnr-timing UNIT=$(UNIT)
	@status=0; $(MAKE) --no-print-directory pnr-eq UNIT=$(UNIT) || status=1; \
	$(MAKE) --no-print-directory pnr-report PNR_REPORT_UNITS=$(UNIT) || status=1; exit $$status

# The RTL of a run is the last commit that changed rtl/, or none if rtl/ differs from it
pnr-synth:
	@rm -rf $(PNR_DIR)/synth && mkdir -p $(PNR_DIR)/synth
	@if git diff --quiet HEAD -- rtl; then git log -1 --format=%h -- rtl > $(PNR_DIR)/synth/rtl_commit; \
	  else echo "pnr: rtl/ has changes that are not committed"; exit 1; fi
	$(PNR_SYNTH_ENV) nice -n 10 $(SYNTH) tools/synth_unit.tcl > $(PNR_DIR)/synth/synth.log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; }
	@cat $(PNR_DIR)/synth/results.txt
	$(if $(PNR_BOXES),mv $(PNR_DIR)/synth/$(UNIT).v $(PNR_DIR)/synth/$(UNIT).boxed.v && \
	  $(PYTHON) syn/cut_boxes.py cut $(PNR_DIR)/synth/$(UNIT).boxed.v $(PNR_DIR)/synth/$(UNIT).v \
	  $(PNR_DIR)/synth/boxes.json --rtl $(PNR_BOX_SOURCES))

pnr-flow:
	@test -s $(PNR_DIR)/synth/$(UNIT).v || { echo "pnr: no netlist of $(UNIT); run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_DIR)/results $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/objects
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_DIR)/synth/$(UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	cp syn/unit.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	nice -n 10 $(PNR_FLOW) $(PNR_TARGET) > $(PNR_DIR)/flow.log 2>&1 || \
	  { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }

# CORNER TIMING
# The routed netlist and its parasitics timed at both corners in OpenSTA, with power
PNR_MACRO_LIBS = $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)
PNR_WC_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS)) $(PNR_MACRO_LIBS)
PNR_BC_LIBS = $(subst _SS_,_FF_,$(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS))) \
  $(PNR_MACRO_LIBS)
pnr-timing:
	@test -s $(PNR_RESULTS)/6_final.spef || { echo "pnr: no routed parasitics of $(UNIT)"; exit 1; }
	@rm -f $(PNR_DIR)/timing.txt*
	@CORNER_LIBS_WC="$(PNR_WC_LIBS)" CORNER_LIBS_BC="$(PNR_BC_LIBS)" LAYOUT_TOP=$(UNIT) \
	  LAYOUT_NETLIST=$(PNR_RESULTS)/6_final.v LAYOUT_SDC=$(PNR_RESULTS)/6_final.sdc \
	  LAYOUT_SPEF=$(PNR_RESULTS)/6_final.spef LAYOUT_TIMING=$(PNR_DIR)/timing.txt \
	  $(POWER_STA) -no_splash -exit syn/corner_timing.tcl > $(PNR_DIR)/timing.log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/timing.log; exit 1; }
	@if grep -q '^Error' $(PNR_DIR)/timing.log; then grep '^Error' $(PNR_DIR)/timing.log | head; exit 1; fi
	@cat $(PNR_DIR)/timing.txt

# EQUIVALENCE
# eqcheck refuses inputs in its own folder and paths through links, so the reference, the
# routed netlist and the synthesis stages are copied one folder down. Tap and filler cells have
# no function and are dropped. The clocks are the inputs named clk or *_clk; with several, the
# check of glitches on them is off, since the staged copies take two gated clocks of one source.
# Exit 0 alone is a pass.
PNR_EQ = $(abspath $(PNR_DIR))/eq
pnr-eq:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "pnr: no routed netlist of $(UNIT)"; exit 1; }
	@rm -rf $(PNR_EQ) && mkdir -p $(PNR_EQ)/in
	@cp $(PNR_DIR)/synth/reference.v $(PNR_DIR)/synth/reference.v.boxes $(PNR_EQ)/in/
	@$(if $(PNR_BOXES),$(PYTHON) syn/cut_boxes.py paste $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/routed.v \
	  $(PNR_DIR)/synth/boxes.json,cp $(PNR_RESULTS)/6_final.v $(PNR_EQ)/in/routed.v)
	@cp -r $(PNR_DIR)/synth/stages $(PNR_EQ)/in/stages
	@{ echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$(subst $(eval) ,$(comma),$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  clocks=$$(sed -n 's/^ *input \(\w*_clk\|clk\);$$/\1/p' $(PNR_EQ)/in/reference.v); \
	  echo "clock: [$$(for clock in $$clocks; do printf "'%s'," $$clock; done | sed 's/,$$//')]"; \
	  if [ $$(echo $$clocks | wc -w) -gt 1 ]; then echo "control_rule: off"; fi; \
	  if grep -q 'input .*\btest_mode\b' $(PNR_EQ)/in/reference.v; then echo "constants: {test_mode: 0}"; fi; \
	  echo "ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(EQCHECK_WALL)"; } > $(PNR_EQ)/job.yaml
	@cd $(PNR_EQ) && nice -n 10 $(EQCHECK) --config job.yaml > check.log 2>&1; status=$$?; \
	echo "$(UNIT) equivalence: $$(grep -m1 -o 'Verdict: [A-Z-]* (exit [0-9]*)' check.log || echo "exit $$status")"; \
	echo "$$status" > status; exit $$status

comma := ,
PNR_EQ_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS)) \
  $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)

# REPORT
PNR_REPORT_UNITS ?= $(PNR_UNITS)
pnr-report:
	@$(PYTHON) syn/pnr_report.py $(foreach unit,$(PNR_REPORT_UNITS),$(PNR_ROOT)/$(unit))

pnr-all:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit || status=1; done; \
	$(MAKE) --no-print-directory pnr-report || status=1; exit $$status
