# POWER
# make power estimates the power of the netlist of make synth with the activity of
# the traffic runs of the default build (dv/tests/power.list), outside CI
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

# Each run is simulated, mapped and reported in an OpenSTA session of its own, at most
# POWER_SESSIONS at once. Every session reads the same netlist, libraries and constraints, and
# every activity file annotates the same pins, so a run comes out as it did in one session for
# all runs. A session holds up to 7 GB.
POWER_SESSIONS ?= 2
POWER_LIB_FILES = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS)) \
  $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)

.PHONY: power
power: $(POWER_SIM)
	@test -s $(SYNTH_DIR)/$(TOP).v && test -s $(SYNTH_DIR)/registers.txt || \
	  { echo "power: no netlist or register record in $(SYNTH_DIR); run make synth first"; exit 1; }
	@test -n "$(POWER_PERIOD)" || { echo "power: no clock period in syn/dky.sdc"; exit 1; }
	@rm -rf $(POWER_DIR) && mkdir -p $(POWER_DIR)
	@$(MAKE) --no-print-directory -j $(POWER_SESSIONS) $(POWER_NAMES:%=power-run-%)
	@for name in $(POWER_NAMES); do \
	  $(PYTHON) tools/power_activity.py units --netlist $(SYNTH_DIR)/$(TOP).v \
	    --mapping $(POWER_DIR)/$$name.mapping.txt --annotation $(POWER_DIR)/$$name.annotation.txt \
	    --design $(POWER_DIR)/$$name.design.txt --instances $(POWER_DIR)/$$name.instances.txt \
	    > $(POWER_DIR)/$$name.power.txt || { cat $(POWER_DIR)/$$name.power.txt; exit 1; }; \
	  echo; echo "== $$name"; cat $(POWER_DIR)/$$name.mapping.txt $(POWER_DIR)/$$name.power.txt; done
	@echo; awk 'FNR == 1 {files[count++] = FILENAME} $$1 == "total" {total[FILENAME] = $$NF} END { \
	  run = total["$(POWER_DIR)/power_run.power.txt"]; pedestal = total["$(POWER_DIR)/power_pedestal.power.txt"]; \
	  if (run <= 0 || pedestal <= 0) {print "power: no total for power_run or power_pedestal"; exit 1} \
	  for (number = 0; number < count; number++) if (files[number] != "$(POWER_DIR)/power_pedestal.power.txt") { \
	    name = files[number]; sub(/.*\//, "", name); sub(/\.power\.txt$$/, "", name); \
	    printf "%s: %.3f mW (routed target at most 120 mW)\n", name, total[files[number]]} \
	  printf "power_pedestal / power_run: %.1f%% (target at most 45%%)\n", 100 * pedestal / run}' \
	  $(POWER_NAMES:%=$(POWER_DIR)/%.power.txt)

# One run: its simulation, its activity on the netlist's pins and its power report
power-run-%:
	@name=$*; seed=$(lastword $(subst :, ,$(filter $*:%,$(POWER_RUNS)))); log=$(POWER_DIR)/$$name.log; \
	echo "simulating $$name seed $$seed"; \
	$(POWER_SIM) +test=$$name +seed=$$seed +saif=$(POWER_DIR)/$$name.rtl.saif $(RUN_FLAGS) > $$log 2>&1; \
	if ! grep -qw PASS $$log || grep -qw FAIL $$log || [ ! -s $(POWER_DIR)/$$name.rtl.saif ]; then \
	  echo "power: $$name failed or wrote no activity ($$log)"; tail -n 5 $$log; exit 1; fi; \
	$(PYTHON) tools/power_activity.py map --registers $(SYNTH_DIR)/registers.txt \
	  --netlist $(SYNTH_DIR)/$(TOP).v --saif $(POWER_DIR)/$$name.rtl.saif --top $(TOP) \
	  --period $(POWER_PERIOD) --out $(POWER_DIR)/$$name.saif > $(POWER_DIR)/$$name.mapping.txt || \
	  { echo "power: activity mapping of $$name failed"; cat $(POWER_DIR)/$$name.mapping.txt; exit 1; }; \
	echo "reporting power of $$name"; sta_log=$(POWER_DIR)/sta.$$name.log; \
	POWER_NETLIST=$(SYNTH_DIR)/$(TOP).v POWER_TOP=$(TOP) POWER_SDC=syn/dky.sdc POWER_PERIOD=$(POWER_PERIOD) \
	  POWER_LIBS="$(POWER_LIB_FILES)" POWER_ACTIVITY=$(POWER_DIR)/$$name.saif POWER_REPORT=$(POWER_DIR)/$$name \
	  $(POWER_STA) -no_splash -exit syn/power.tcl > $$sta_log 2>&1 || \
	  { echo "power: the power report of $$name failed"; tail -n 20 $$sta_log; exit 1; }; \
	if grep -q '^Error' $$sta_log; then \
	  echo "power: errors in the power report of $$name"; grep '^Error' $$sta_log | head; exit 1; fi; \
	echo "power of $$name reported"

# ROUTED POWER
# make pnr-power takes the routed netlist and parasitics of every unit that make pnr has laid
# out, in the first folder of PNR_POWER_FROM that holds it, maps the activity of each instance of
# the unit in the runs onto it through the unit synthesis's register record and reports its
# power in OpenSTA at the slow corner, clock tree included. make pnr-power-sim writes the
# activity first. A unit synthesized before the record was written is synthesized once more,
# and its netlist must come out the same as the one that was laid out.
PNR_POWER_DIR = $(or $(BUILD_DIR),build)/pnr_power
PNR_POWER_FROM ?= $(PNR_ROOT)
PNR_POWER_VOLTAGE = $(shell sed -n 's/^ *nom_voltage : \([0-9.]*\);/\1/p' \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib | head -n 1)

# Every unit of the sum with its instances (* for a lane), and the part of the design it is in;
# the walker, packer, builder lanes and the configuration units are inside the units that hold them
PNR_POWER_UNITS = dky_phase_lock=u_phase_lock=timing dky_trigger_timing=u_trigger_timing=timing \
  dky_apb_regs=u_apb_regs=configuration dky_cfg_regs=u_cfg_regs=configuration \
  dky_input_capture=u_input_capture=input_capture dky_lane=g_lane[*].u_lane=lane \
  dky_channel_bank=g_lane[*].u_lane.u_channel_bank=lane \
  dky_pz_filter=g_lane[*].u_lane.u_pz_filter=lane \
  dky_pedestal_tracker=g_lane[*].u_lane.u_pedestal_tracker=lane \
  dky_hit_finder=g_lane[*].u_lane.u_hit_finder=lane \
  dky_lane_history=g_lane[*].u_lane.u_lane_history=lane \
  dky_neighbor_keep=u_neighbor_keep=neighbour_keep dky_self_test=u_self_test=self-test \
  dky_latency_buffer=u_latency_buffer=latency_buffer dky_event_builder=u_event_builder=event_builder \
  dky_derandomizer=u_derandomizer=derandomizer dky_link_framer=u_link_framer=link_framer \
  dky_trigger_primitive=u_trigger_primitive=trigger_primitives \
  dky_optimal_filter=u_optimal_filter=optimal_filter

.PHONY: pnr-power pnr-power-sim pnr-power-report
pnr-power: pnr-power-sim
	@$(MAKE) --no-print-directory pnr-power-report

pnr-power-sim: $(POWER_SIM)
	@mkdir -p $(PNR_POWER_DIR)
	@git log -1 --format=%h -- rtl > $(PNR_POWER_DIR)/rtl_commit
	@git diff --quiet HEAD -- rtl || echo "with changes not committed" >> $(PNR_POWER_DIR)/rtl_commit
	@for run in $(POWER_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$(PNR_POWER_DIR)/$$name.log; \
	  echo "simulating $$name seed $$seed"; rm -f $(PNR_POWER_DIR)/$$name.rtl.saif; \
	  $(POWER_SIM) +test=$$name +seed=$$seed +saif=$(PNR_POWER_DIR)/$$name.rtl.saif $(RUN_FLAGS) > $$log 2>&1; \
	  if ! grep -qw PASS $$log || grep -qw FAIL $$log || [ ! -s $(PNR_POWER_DIR)/$$name.rtl.saif ]; then \
	    echo "pnr-power: $$name failed or wrote no activity ($$log)"; tail -n 5 $$log; exit 1; fi; \
	done

# Each unit runs one session a run, side by side, so the units go one at a time without -j
PNR_POWER_UNIT_NAMES = $(foreach entry,$(PNR_POWER_UNITS),$(firstword $(subst =, ,$(entry))))
pnr-power-report: $(PNR_POWER_UNIT_NAMES:%=pnr-power-unit-%)
	@$(PYTHON) tools/power_activity.py routed --dir $(PNR_POWER_DIR) --runs "$(POWER_NAMES)" \
	  --period $(POWER_PERIOD) --voltage $(PNR_POWER_VOLTAGE) \
	  --units "$(foreach entry,$(PNR_POWER_UNITS),$(firstword $(subst =, ,$(entry)))=$(lastword $(subst =, ,$(entry))))" \
	  > $(PNR_POWER_DIR)/table.txt; status=$$?; cat $(PNR_POWER_DIR)/table.txt; exit $$status

.PHONY: pnr-power-check
pnr-power-check:
	@for name in $(POWER_NAMES); do test -s $(PNR_POWER_DIR)/$$name.rtl.saif || \
	  { echo "pnr-power: no activity of $$name; run make pnr-power-sim"; exit 1; }; done
	@test -n "$(POWER_PERIOD)" && test -n "$(PNR_POWER_VOLTAGE)" || \
	  { echo "pnr-power: no clock period or supply voltage"; exit 1; }

pnr-power-unit-%: pnr-power-check
	@$(MAKE) --no-print-directory pnr-power-unit UNIT=$* \
	  PNR_POWER_PATTERN='$(word 2,$(subst =, ,$(filter $*=%,$(PNR_POWER_UNITS))))'

# One unit: its routed folder, its register record, the activity of each instance, one session
PNR_POWER_UNIT_DIR = $(PNR_POWER_DIR)/$(UNIT)
PNR_POWER_ROUTED = $(firstword $(foreach root,$(PNR_POWER_FROM),$(if $(wildcard \
  $(root)/$(UNIT)/results/asap7/$(UNIT)/base/6_final.spef),$(root)/$(UNIT))))
PNR_POWER_BASE = $(PNR_POWER_ROUTED)/results/asap7/$(UNIT)/base
PNR_POWER_RECORD = $(firstword $(wildcard $(PNR_POWER_ROUTED)/synth/registers.txt) \
  $(PNR_POWER_UNIT_DIR)/synth/registers.txt)
PNR_POWER_SYNTH = $(dir $(PNR_POWER_RECORD))$(UNIT).v
# A unit is reported again when its layout, record, activity or scripts are newer than its last report.
# find fails on a missing input, which then counts as changed.
PNR_POWER_INPUTS = $(PNR_POWER_BASE)/6_final.v $(PNR_POWER_BASE)/6_final.spef $(PNR_POWER_BASE)/6_final.sdc \
  $(wildcard $(PNR_POWER_ROUTED)/synth/registers.txt) $(POWER_NAMES:%=$(PNR_POWER_DIR)/%.rtl.saif) \
  tools/power_activity.py syn/unit_power.tcl
.PHONY: pnr-power-unit
pnr-power-unit: SHELL = /bin/bash
pnr-power-unit:
	@if [ -n "$(PNR_POWER_ROUTED)" ] && [ "$$(cat $(PNR_POWER_UNIT_DIR)/done 2>/dev/null)" = "$(abspath $(PNR_POWER_ROUTED))" ] && \
	  newer=$$(find $(PNR_POWER_INPUTS) -newer $(PNR_POWER_UNIT_DIR)/done) && [ -z "$$newer" ]; then \
	  echo "$(UNIT): up to date"; exit 0; fi; \
	rm -rf $(PNR_POWER_UNIT_DIR)/done $(PNR_POWER_UNIT_DIR)/*.txt $(PNR_POWER_UNIT_DIR)/*.saif $(PNR_POWER_UNIT_DIR)/*.log; \
	mkdir -p $(PNR_POWER_UNIT_DIR); \
	if [ -z "$(PNR_POWER_ROUTED)" ]; then echo "not routed" > $(PNR_POWER_UNIT_DIR)/source.txt; \
	  echo "$(UNIT): not routed"; exit 0; fi; \
	echo "$(abspath $(PNR_POWER_BASE)) $(abspath $(PNR_POWER_ROUTED))/logs/asap7/$(UNIT)/base" \
	  > $(PNR_POWER_UNIT_DIR)/source.txt; \
	cat $(PNR_POWER_ROUTED)/synth/rtl_commit >> $(PNR_POWER_UNIT_DIR)/source.txt 2>/dev/null || \
	  echo "unknown" >> $(PNR_POWER_UNIT_DIR)/source.txt; \
	if [ ! -s $(PNR_POWER_ROUTED)/synth/registers.txt ]; then \
	  $(MAKE) --no-print-directory pnr-synth UNIT=$(UNIT) PNR_ROOT=$(PNR_POWER_DIR) > /dev/null || exit 1; \
	  cmp -s $(PNR_POWER_UNIT_DIR)/synth/$(UNIT).v $(PNR_POWER_ROUTED)/synth/$(UNIT).v || \
	    { echo "pnr-power: $(UNIT) synthesized again differs from its laid-out netlist"; exit 1; }; fi; \
	$(PYTHON) tools/power_activity.py instances --saif $(PNR_POWER_DIR)/$(firstword $(POWER_NAMES)).rtl.saif \
	  --pattern '$(PNR_POWER_PATTERN)' > $(PNR_POWER_UNIT_DIR)/instances.txt || \
	  { cat $(PNR_POWER_UNIT_DIR)/instances.txt; exit 1; }; \
	for name in $(POWER_NAMES); do \
	  $(PYTHON) tools/power_activity.py map --registers $(PNR_POWER_RECORD) \
	    --netlist $(PNR_POWER_BASE)/6_final.v --saif $(PNR_POWER_DIR)/$$name.rtl.saif --top $(UNIT) \
	    --scopes $(PNR_POWER_UNIT_DIR)/instances.txt --out $(PNR_POWER_UNIT_DIR)/$$name \
	    $(if $(wildcard $(PNR_POWER_ROUTED)/synth/boxes.json),--boxes $(PNR_POWER_ROUTED)/synth/boxes.json) \
	    --synth-netlist $(PNR_POWER_SYNTH) --libs "$(PNR_WC_LIBS)" \
	    --layout-log $(PNR_POWER_ROUTED)/logs/asap7/$(UNIT)/base/2_1_floorplan.log \
	    --period $(POWER_PERIOD) || { echo "pnr-power: activity of $$name not mapped onto $(UNIT)"; exit 1; }; \
	done; \
	sessions=; for name in $(POWER_NAMES); do \
	  activity=$$(ls $(PNR_POWER_UNIT_DIR)/$$name.*.saif); reports=$$(echo "$$activity" | sed 's/\.saif$$//'); \
	  UNIT_LIBS="$(PNR_WC_LIBS)" UNIT_TOP=$(UNIT) UNIT_NETLIST=$(PNR_POWER_BASE)/6_final.v \
	    UNIT_SDC=$(PNR_POWER_BASE)/6_final.sdc UNIT_SPEF=$(PNR_POWER_BASE)/6_final.spef \
	    UNIT_PERIOD=$(POWER_PERIOD) UNIT_ACTIVITY="$$activity" UNIT_REPORT="$$reports" \
	    nice -n 10 $(POWER_STA) -no_splash -exit syn/unit_power.tcl > $(PNR_POWER_UNIT_DIR)/sta.$$name.log 2>&1 & \
	  sessions="$$sessions $$!:$$name"; done; \
	for session in $$sessions; do log=$(PNR_POWER_UNIT_DIR)/sta.$${session#*:}.log; \
	  wait $${session%%:*} || { echo "pnr-power: the power report of $(UNIT) failed"; tail -n 20 $$log; exit 1; }; \
	  if grep -q '^Error' $$log; then \
	    echo "pnr-power: errors in the power report of $(UNIT)"; grep '^Error' $$log | head; exit 1; fi; done; \
	echo "$(abspath $(PNR_POWER_ROUTED))" > $(PNR_POWER_UNIT_DIR)/done; \
	echo "$(UNIT): $$(wc -l < $(PNR_POWER_UNIT_DIR)/instances.txt) instances from $(PNR_POWER_ROUTED)"
