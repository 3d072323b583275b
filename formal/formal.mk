# FORMAL
# Each formal/NAME.sby is one proof and every task in it must return PASS.
# A failed, undecided or timed-out task fails the target, and every task runs
# before the verdict. Tasks run side by side, one core each, up to JOBS at once.
BUILD_DIR ?= build
SBY ?= sby
FORMAL_DIR = $(BUILD_DIR)/formal
FORMAL_PROOFS := $(patsubst formal/%.sby,%,$(wildcard formal/*.sby))

# A proof without a tasks section is one task of its own name
formal_tasks = $(or $(shell awk '/^\[/ {on = ($$0 == "[tasks]"); next} on && NF {print $$1}' \
  formal/$(1).sby),$(1))
FORMAL_RUNS := $(foreach proof,$(FORMAL_PROOFS),$(addprefix $(proof)/,$(call formal_tasks,$(proof))))
FORMAL_RESULTS := $(FORMAL_RUNS:%=$(FORMAL_DIR)/%.result)

$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@proof=$(firstword $(subst /, ,$*)); task=$(lastword $(subst /, ,$*)); \
	log=$(@:.result=.log); \
	if [ $$task = $$proof ]; then task=; fi; \
	if TMPDIR=/tmp $(SBY) -f -j 1 --prefix $(@:.result=) formal/$$proof.sby $$task > $$log 2>&1; \
	then echo pass > $@; else echo fail > $@; fi; \
	echo "$$(tr a-z A-Z < $@) formal $* ($$log): $$(grep -h ' DONE ' $$log | sed 's/^.*\] DONE //' | head -n 1)"

.PHONY: formal
formal:
	@rm -rf $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(FORMAL_RESULTS) || true
	@failed=0; \
	for result in $(FORMAL_RESULTS); do \
	  [ "$$(cat $$result 2>/dev/null)" = pass ] || { failed=$$((failed + 1)); echo "not passed: $$result"; }; \
	done; \
	echo "formal: $$failed of $(words $(FORMAL_RESULTS)) tasks not passed"; \
	[ $$failed -eq 0 ] && [ -n "$(FORMAL_RESULTS)" ]
