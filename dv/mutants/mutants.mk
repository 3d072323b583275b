# MUTATION TESTS
# The run and its copies go to $(BUILD_DIR)/mutants. MUTANT_JOBS mutants build
# and run at a time, each on one core. The proof command comes from tools/. The
# unmodified runs that make test passed on the same sources are taken from its results.
MUTANT_JOBS ?= 6
MUTANT_IDS ?=

.PHONY: mutants
mutants:
	JOBS=$(MUTANT_JOBS) MUTANT_DIR=$(abspath $(BUILD_DIR))/mutants \
	  MUTANT_PROVE=$(abspath $(MUTANT_PROVE)) MUTANT_PROOF_LIBS="$(MUTANT_PROOF_LIBS)" \
	  MUTANT_BASE_RUN_FLAGS="$(RUN_FLAGS)" MUTANT_TEST_RESULTS=$(abspath $(RESULTS)) \
	  dv/mutants/run.sh $(MUTANT_IDS)
