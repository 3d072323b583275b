# POWER
# make power estimates the power of the netlist of make synth with the activity of
# two traffic runs of the default build (dv/tests/power.list), outside CI
POWER_DIR = $(or $(BUILD_DIR),build)/power
POWER_SIM = $(or $(BUILD_DIR),build)/sim_power/V$(TOP)
POWER_LIST := dv/tests/power.list
POWER_RUNS = $(shell sed -e 's/\#.*//' $(POWER_LIST) | awk 'NF >= 2 {print $$1 ":" $$2}')
POWER_NAMES = $(foreach run,$(POWER_RUNS),$(firstword $(subst :, ,$(run))))
POWER_PERIOD = $(shell sed -n 's/^set clk_period \([0-9]*\)$$/\1/p' syn/dky.sdc)
POWER_STA ?= sta

# The same harness, with a SAIF writer that the power tests open for their window
$(POWER_SIM): FORCE
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(VERILATE_FLAGS) --trace-saif -CFLAGS -DDKY_POWER_TRACE --top-module $(TOP) \
	  -Mdir $(@D) $(HARNESS_INCLUDE) -f $(SIM_LIST) -f rtl/build_default.f $(HARNESS_CPP)

.PHONY: power
power: $(POWER_SIM)
	@test -s $(SYNTH_DIR)/$(TOP).v && test -s $(SYNTH_DIR)/registers.txt || \
	  { echo "power: no netlist or register record in $(SYNTH_DIR); run make synth first"; exit 1; }
	@test -n "$(POWER_PERIOD)" || { echo "power: no clock period in syn/dky.sdc"; exit 1; }
	@rm -rf $(POWER_DIR) && mkdir -p $(POWER_DIR)
	@for run in $(POWER_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$(POWER_DIR)/$$name.log; \
	  echo "simulating $$name seed $$seed"; \
	  $(POWER_SIM) +test=$$name +seed=$$seed +saif=$(POWER_DIR)/$$name.rtl.saif $(RUN_FLAGS) > $$log 2>&1; \
	  if ! grep -qw PASS $$log || grep -qw FAIL $$log || [ ! -s $(POWER_DIR)/$$name.rtl.saif ]; then \
	    echo "power: $$name failed or wrote no activity ($$log)"; tail -n 5 $$log; exit 1; fi; \
	  $(PYTHON) tools/power_activity.py map --registers $(SYNTH_DIR)/registers.txt \
	    --netlist $(SYNTH_DIR)/$(TOP).v --saif $(POWER_DIR)/$$name.rtl.saif --top $(TOP) \
	    --period $(POWER_PERIOD) --out $(POWER_DIR)/$$name.saif > $(POWER_DIR)/$$name.mapping.txt || \
	    { echo "power: activity mapping of $$name failed"; cat $(POWER_DIR)/$$name.mapping.txt; exit 1; }; \
	done
	@echo "reporting power"
	@POWER_NETLIST=$(SYNTH_DIR)/$(TOP).v POWER_TOP=$(TOP) POWER_SDC=syn/dky.sdc POWER_PERIOD=$(POWER_PERIOD) \
	  POWER_LIBS="$(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS)) $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)" \
	  POWER_ACTIVITY="$(POWER_NAMES:%=$(POWER_DIR)/%.saif)" POWER_REPORT="$(POWER_NAMES:%=$(POWER_DIR)/%)" \
	  $(POWER_STA) -no_splash -exit syn/power.tcl > $(POWER_DIR)/sta.log 2>&1 || \
	  { echo "power: the power report failed"; tail -n 20 $(POWER_DIR)/sta.log; exit 1; }
	@if grep -q '^Error' $(POWER_DIR)/sta.log; then \
	  echo "power: errors in the power report"; grep '^Error' $(POWER_DIR)/sta.log | head; exit 1; fi
	@for name in $(POWER_NAMES); do \
	  $(PYTHON) tools/power_activity.py units --netlist $(SYNTH_DIR)/$(TOP).v \
	    --mapping $(POWER_DIR)/$$name.mapping.txt --annotation $(POWER_DIR)/$$name.annotation.txt \
	    --design $(POWER_DIR)/$$name.design.txt --instances $(POWER_DIR)/$$name.instances.txt \
	    > $(POWER_DIR)/$$name.power.txt || { cat $(POWER_DIR)/$$name.power.txt; exit 1; }; \
	  echo; echo "== $$name"; cat $(POWER_DIR)/$$name.mapping.txt $(POWER_DIR)/$$name.power.txt; done
	@echo; awk '$$1 == "total" {total[FILENAME] = $$NF} END { \
	  run = total["$(POWER_DIR)/power_run.power.txt"]; pedestal = total["$(POWER_DIR)/power_pedestal.power.txt"]; \
	  if (run <= 0 || pedestal <= 0) {print "power: no total for power_run or power_pedestal"; exit 1} \
	  printf "power_pedestal / power_run: %.1f%% (target at most 45%%)\n", 100 * pedestal / run}' \
	  $(POWER_NAMES:%=$(POWER_DIR)/%.power.txt)
