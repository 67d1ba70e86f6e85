# The simulation-heavy CI steps under one make, so that they share its job slots. With -jN no more than N
# simulations, builds and proofs run at once over all the steps together.

SHELL := bash
STEPS := test coverage mutants-ci formal-ci
LOG := build/ci

.PHONY: all $(STEPS)
all: $(STEPS)

# CI runs three top-level suites at fewer seeds than make test does, to stay within its two-core limit
test_ARGS := top_SEEDS=1 rec_long_SEEDS=1 stress_SEEDS='1 2'

# A step that fails is recorded and the others go on. The time keyword also counts the CPU time of every
# process below the step, because each level waits for its children.
$(STEPS):
	+@echo "=== make $@ started"; \
	TIMEFORMAT='wall %R user %U sys %S'; code=0; \
	{ time $(MAKE) --no-print-directory $@ $($@_ARGS) > $(LOG)/$@.log 2>&1 < /dev/null; } 2> $(LOG)/$@.time || code=$$?; \
	echo $$code > $(LOG)/$@.exit; \
	echo "=== make $@ ended with exit code $$code"
