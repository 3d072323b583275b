# FORMAL
# Each formal/NAME.sby is one proof and every task in it must return PASS.
# A failed, undecided or timed-out proof fails the target, and every proof
# runs before the verdict. Proofs run one at a time on one core each.
BUILD_DIR ?= build
SBY ?= sby
FORMAL_DIR = $(BUILD_DIR)/formal
FORMAL_PROOFS := $(patsubst formal/%.sby,%,$(wildcard formal/*.sby))

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR)
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  log=$(FORMAL_DIR)/$$proof.log; \
	  if TMPDIR=/tmp $(SBY) -f -j 1 --prefix $(FORMAL_DIR)/$$proof formal/$$proof.sby > $$log 2>&1; \
	  then echo "PASS formal $$proof ($$log)"; \
	  else echo "FAIL formal $$proof ($$log)"; failed=$$((failed + 1)); fi; \
	  grep -h ' DONE ' $$log | sed 's/^.*\/\([^/]*\)\] DONE/  \1/'; \
	done; \
	echo "formal: $$failed of $(words $(FORMAL_PROOFS)) proofs not passed"; \
	[ $$failed -eq 0 ] && [ -n "$(FORMAL_PROOFS)" ]
