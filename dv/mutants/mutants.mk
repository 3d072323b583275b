# MUTATION TESTS
# The run and its copies go to $(BUILD_DIR)/mutants. MUTANT_JOBS mutants build
# and run at a time, each on one core.
MUTANT_JOBS ?= 6
MUTANT_IDS ?=
EQY ?= eqy

.PHONY: mutants
mutants:
	JOBS=$(MUTANT_JOBS) MUTANT_DIR=$(abspath $(BUILD_DIR))/mutants EQY=$(EQY) \
	  dv/mutants/run.sh $(MUTANT_IDS)
