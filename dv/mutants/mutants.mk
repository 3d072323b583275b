# MUTATION TESTS
MUTANT_JOBS ?= 3
MUTANT_IDS ?=

.PHONY: mutants
mutants:
	JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_IDS)
