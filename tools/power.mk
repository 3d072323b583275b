# POWER
# make power estimates the power of the netlist of make synth with the activity of
# two traffic runs of the default build (dv/tests/power.list), outside CI
POWER_DIR = $(or $(BUILD_DIR),build)/power
POWER_SIM = $(or $(BUILD_DIR),build)/sim_power/V$(TOP)
POWER_LIST := dv/tests/power.list
POWER_RUNS = $(shell sed -e 's/\#.*//' $(POWER_LIST) | awk 'NF >= 2 {print $$1 ":" $$2}')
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
	@rm -rf $(POWER_DIR) && mkdir -p $(POWER_DIR)
	@for run in $(POWER_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$(POWER_DIR)/$$name.log; \
	  echo "simulating $$name seed $$seed"; \
	  $(POWER_SIM) +test=$$name +seed=$$seed +saif=$(POWER_DIR)/$$name.saif $(RUN_FLAGS) > $$log 2>&1; \
	  if ! grep -qw PASS $$log || grep -qw FAIL $$log || [ ! -s $(POWER_DIR)/$$name.saif ]; then \
	    echo "power: $$name failed or wrote no activity ($$log)"; tail -n 5 $$log; exit 1; fi; \
	  $(PYTHON) tools/power_activity.py --registers $(SYNTH_DIR)/registers.txt \
	    --netlist $(SYNTH_DIR)/$(TOP).v --saif $(POWER_DIR)/$$name.saif \
	    --out $(POWER_DIR)/$$name.activity.tcl > $(POWER_DIR)/$$name.mapping.txt || \
	    { echo "power: activity mapping of $$name failed"; cat $(POWER_DIR)/$$name.mapping.txt; exit 1; }; \
	done
	@POWER_NETLIST=$(SYNTH_DIR)/$(TOP).v POWER_TOP=$(TOP) POWER_SDC=syn/dky.sdc \
	  POWER_LIBS="$(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS)) $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)" \
	  POWER_ACTIVITY="$(foreach run,$(POWER_RUNS),$(POWER_DIR)/$(firstword $(subst :, ,$(run))).activity.tcl)" \
	  POWER_REPORT="$(foreach run,$(POWER_RUNS),$(POWER_DIR)/$(firstword $(subst :, ,$(run))).power.txt)" \
	  $(POWER_STA) -no_splash -exit syn/power.tcl > $(POWER_DIR)/sta.log 2>&1 || \
	  { echo "power: the power report failed"; tail -n 20 $(POWER_DIR)/sta.log; exit 1; }
	@for run in $(POWER_RUNS); do name=$${run%%:*}; echo; echo "== $$name"; \
	  test -s $(POWER_DIR)/$$name.power.txt || { echo "power: no report for $$name"; exit 1; }; \
	  cat $(POWER_DIR)/$$name.mapping.txt $(POWER_DIR)/$$name.power.txt; done
