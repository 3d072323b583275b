include tools/tools.mk
include tools/synth.mk
include formal/formal.mk
include dv/mutants/mutants.mk

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.SECONDEXPANSION:

BUILD_DIR ?= build
JOBS ?= $(shell nproc)
TOP := dky_top
BUILDS := default min c100
RTL_LIST := rtl/dky_rtl.f
SIM_LIST := rtl/dky_sim.f
HARNESS_CPP = $(abspath $(wildcard dv/harness/*.cpp dv/model/*.cpp dv/tests/*.cpp))
HARNESS_INCLUDE = -CFLAGS -I$(abspath dv/harness) -CFLAGS -I$(abspath dv/model) \
  -CFLAGS -I$(abspath dv/tests)
TEST_LIST := dv/tests/tests.list
KNOWN_LIST := dv/tests/known_issues.list
RESULTS := $(BUILD_DIR)/results

.PHONY: all lint elab test test-plain long coverage clean FORCE
all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))
lint-%: FORCE
	$(LINT_CMD) --top-module $(TOP) -f $(SIM_LIST) -f rtl/build_$*.f
	$(SLANG_CMD) --top $(TOP) -f $(SIM_LIST) -f rtl/build_$*.f

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))
elab-%: FORCE
	$(ELAB_CMD) --top $(TOP) -f $(RTL_LIST) -f rtl/build_$*.f

# UNIT TESTS
# Each folder dv/unit/NAME/ holds a test.mk that sets, for its own NAME:
#   NAME_TOP    top module of the bench
#   NAME_SV     SystemVerilog sources, from the repository root
#   NAME_CPP    C++ sources of the harness
#   NAME_FLAGS  further simulator options, such as parameters (optional)
#   NAME_RUN    command that runs the test, if not $(NAME_BIN) alone (optional)
# The command must exit nonzero on a failure.
UNITS := $(patsubst dv/unit/%/test.mk,%,$(wildcard dv/unit/*/test.mk))
$(foreach unit,$(UNITS),$(eval $(unit)_BIN = $(BUILD_DIR)/unit/$(unit)/V$$($(unit)_TOP)))
include $(wildcard dv/unit/*/test.mk)

$(BUILD_DIR)/unit/%.bin: FORCE
	@mkdir -p $(BUILD_DIR)/unit/$*
	$(SIM_VERILATE) $(VERILATE_FLAGS) $(UNIT_WAIVERS) --top-module $($*_TOP) -Mdir $(BUILD_DIR)/unit/$* \
	  $($*_FLAGS) $($*_SV) $(abspath $($*_CPP))
	touch $@

$(RESULTS)/unit/%.result: $(BUILD_DIR)/unit/%.bin
	@mkdir -p $(@D)
	@TIMEFORMAT=%U+%S; \
	if { time $(or $($*_RUN),$($*_BIN)) > $(@:.result=.log) 2>&1; } 2> $(@:.result=.time); \
	then status=pass; else status=fail; fi; \
	if sed -e 's/#.*//' $(KNOWN_LIST) 2>/dev/null | \
	  awk '$$1 == "$*" && $$3 == "unit" {found = 1} END {exit !found}'; \
	then status=known-$$status; fi; \
	echo "$$status unit $* $$($(run_cpu)) $(RUN_DIGEST)" > $@; \
	echo "$$(tr a-z A-Z < $@ | cut -d' ' -f1) unit $* ($(@:.result=.log))"

# TOP-LEVEL TESTS
# dv/tests/tests.list has lines NAME SEED BUILD, and known_issues.list lines
# NAME SEED BUILD REASON for failures that are expected for now; a unit test is
# listed there as NAME - unit REASON.
TOP_RUNS := $(shell sed -e 's/\#.*//' $(TEST_LIST) 2>/dev/null | awk 'NF >= 3 {print $$3 "/" $$1 "/" $$2}')
run_field = $(word $(1),$(subst /, ,$*))

# The parameters of a build file reach the testbench as -DDKY_NAME=VALUE
build_defines = $(shell sed -n -e 's/^-G\(NUM_CHANNELS\|NUM_NEIGHBORS\|LATENCY_DEPTH\)=\([0-9]*\).*/-CFLAGS -DDKY_\1=\2/p' rtl/build_$(1).f)

$(BUILD_DIR)/sim_%/V$(TOP): FORCE
	@mkdir -p $(@D)
	$(SIM_VERILATE) $(VERILATE_FLAGS) --top-module $(TOP) -Mdir $(@D) $(HARNESS_INCLUDE) \
	  $(call build_defines,$*) -f $(SIM_LIST) -f rtl/build_$*.f $(HARNESS_CPP)

$(RESULTS)/top/%.result: $(BUILD_DIR)/sim_$$(call run_field,1)/V$(TOP)
	@mkdir -p $(@D)
	@log=$(@:.result=.log); TIMEFORMAT=%U+%S; \
	if { time $< +test=$(call run_field,2) +seed=$(call run_field,3) $(RUN_FLAGS) \
	  $(if $(COVERAGE_RUN),+verilator+coverage+file+$(@:.result=.dat)) > $$log 2>&1; } 2> $(@:.result=.time) \
	  && grep -qw PASS $$log && ! grep -qw FAIL $$log; then status=pass; else status=fail; fi; \
	if sed -e 's/#.*//' $(KNOWN_LIST) 2>/dev/null | \
	  awk '$$1 == "$(call run_field,2)" && $$2 == "$(call run_field,3)" && $$3 == "$(call run_field,1)" {found = 1} END {exit !found}'; \
	then status=known-$$status; fi; \
	echo "$$status top $(call run_field,1) $(call run_field,2) $(call run_field,3) $$($(run_cpu)) $(RUN_DIGEST)" > $@; \
	echo "$$(tr a-z A-Z < $@ | cut -d' ' -f1) $(call run_field,2) seed $(call run_field,3) build $(call run_field,1) ($$log)"

# PROCESSOR TIME AND SOURCES OF A RUN
# A result line ends with the run's user and system seconds and the digest of the sources and
# settings that make test ran it with, so that make mutants can take a passed run as its
# unmodified run. A run made outside make test has no digest.
run_cpu = awk -F+ 'END {printf "%.1f", $$1 + $$2}' $(@:.result=.time)
RUN_DIGEST ?= -
RUN_SETTINGS = $(strip $(SIM_VERILATE) $(WAIVERS) $(OPT_FLAGS) $(RUN_FLAGS))

.PHONY: run-digest
run-digest:
	@files=$$(git ls-files -z --cached --others --exclude-standard 2>/dev/null | xargs -0r sha1sum); \
	if [ -n "$$files" ]; then printf '%s\n%s\n' "$$files" '$(RUN_SETTINGS)' | sha1sum | cut -c1-16; \
	else echo -; fi

# SUMMARY
# A run whose result is missing, because its build failed, counts as failed. The longest runs
# start first, then the unit benches, so that no long run is left alone at the end.
LONG_RUNS := ped_accuracy ped_accuracy_k12_fast ped_run_accuracy windows e2e_basic apb_regs \
  latency_edges realign_acquire e2e_backpressure throughput bcid_wrap phase_realign retention_volume \
  of_throughput of_windows of_precision of_resolution of_volume
UNIT_RESULTS := $(UNITS:%=$(RESULTS)/unit/%.result)
TOP_RESULTS := $(TOP_RUNS:%=$(RESULTS)/top/%.result)
ALL_RESULTS := $(UNIT_RESULTS) $(TOP_RESULTS)
FIRST_RUNS := $(foreach name,$(LONG_RUNS),$(foreach run,$(TOP_RUNS),$(if $(filter $(name),$(word 2,$(subst /, ,$(run)))),$(run))))
ORDERED_RESULTS := $(FIRST_RUNS:%=$(RESULTS)/top/%.result) $(UNIT_RESULTS) \
  $(filter-out $(FIRST_RUNS:%=$(RESULTS)/top/%.result),$(TOP_RESULTS))

test:
	@rm -rf $(RESULTS)
	@digest=$$($(MAKE) --no-print-directory -s run-digest); \
	$(MAKE) --no-print-directory -k -j$(JOBS) RUN_DIGEST=$$digest $(ORDERED_RESULTS) || true
	@passed=0; failed=0; known=0; fixed=""; \
	for result in $(ALL_RESULTS); do \
	  status=$$(cut -d' ' -f1 $$result 2>/dev/null || echo missing); \
	  case $$status in \
	    pass) passed=$$((passed + 1));; \
	    known-fail) known=$$((known + 1));; \
	    known-pass) passed=$$((passed + 1)); fixed="$$fixed $$(awk '{NF -= 2; print}' $$result | cut -d' ' -f2-)";; \
	    *) failed=$$((failed + 1)); echo "not passed: $$result";; \
	  esac; \
	done; \
	cat $(ALL_RESULTS) 2>/dev/null | awk '{total += $$(NF - 1)} \
	  END {printf "runs: %.0f s of processor time\n", total}'; \
	echo "longest runs, processor seconds:"; \
	cat $(ALL_RESULTS) 2>/dev/null | awk '{cpu = $$(NF - 1); NF -= 2; $$1 = ""; printf "%8.1f%s\n", cpu, $$0}' | \
	  sort -rn | head -10; \
	echo "test: $$passed passed, $$failed failed"; \
	echo "known issues: $$known failed as listed"; \
	if [ -n "$$fixed" ]; then echo "known issues that now pass, to be taken off the list:$$fixed"; fi; \
	[ $$failed -eq 0 ] && [ $$((passed + known)) -gt 0 ]

# LONG RUNS
# More random seeds and the long throughput run, outside CI, with the summary of make test
LONG_LIST := dv/tests/long.list
long:
	@$(MAKE) --no-print-directory test TEST_LIST=$(LONG_LIST)

# PLAIN VERILATOR AND COVERAGE
# The same units and runs, built with plain Verilator. Coverage data come from the
# top-level runs; bound checkers and the behavioural macro models are left out of the
# figures, because they are testbench code, not part of the design. The cover points
# of the checkers are counted, and the functions of the exclusion list are left out.
PLAIN_DIR := $(BUILD_DIR)/plain
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_EXCLUDE := --exclude rtl/checkers/ --exclude rtl/wrappers/macros/
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.list

# test-plain runs the binaries of the coverage run, so that one build serves both
# targets. Its runs keep their coverage data beside their logs, which are not merged.
test-plain:
	@$(MAKE) --no-print-directory test BUILD_DIR=$(COVERAGE_DIR) RESULTS=$(PLAIN_DIR)/results \
	  SIM_VERILATE="$(VERILATOR)" OPT_FLAGS="$(PLAIN_OPT_FLAGS) $(COVERAGE_FLAGS)" \
	  COVERAGE_RUN=1

coverage:
	@status=0; \
	$(MAKE) --no-print-directory test BUILD_DIR=$(COVERAGE_DIR) SIM_VERILATE="$(VERILATOR)" \
	  OPT_FLAGS="$(PLAIN_OPT_FLAGS) $(COVERAGE_FLAGS)" COVERAGE_RUN=1 || status=1; \
	for run in $(TOP_RUNS); do \
	  if [ ! -s $(COVERAGE_DIR)/results/top/$$run.dat ]; then echo "no coverage data from $$run"; status=1; fi; \
	done; \
	data=$$(find $(COVERAGE_DIR)/results/top -name '*.dat'); \
	[ -n "$$data" ] || { echo "no coverage data"; exit 1; }; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$data && \
	$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat && \
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat && \
	$(PYTHON) dv/coverage_summary.py $(COVERAGE_DIR)/merged.dat $(COVERAGE_EXCLUDE) \
	  --files $(RTL_LIST) --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  --exclusions $(COVERAGE_EXCLUSIONS) --plan doc/test_plan.rst \
	  | tee $(COVERAGE_DIR)/summary.txt || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)

FORCE:

# POWER
include tools/power.mk

# NETLIST TESTS
include tools/netlist.mk

# LAYOUT
include tools/pnr.mk
