# Loggerhead-TSU build and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
TOP := lh_tsu
TOP_FILES := rtl/lh_tsu.f
MACRO_MODELS := $(shell cat dv/models/models.f)
KNOWN_ISSUES := dv/known_issues.txt
LINT_WAIVERS := lint/verilator_waivers.vlt
SLANG_WAIVERS := lint/slang_waivers.f
SDC := syn/constraints.sdc

# Python from the project's virtual environment when there is one
VENV ?= $(BUILD)/venv
ifneq ($(wildcard $(VENV)/bin/python),)
export PATH := $(abspath $(VENV))/bin:$(PATH)
export VIRTUAL_ENV := $(abspath $(VENV))
endif
PYTHON ?= python3

include tools/tools.mk

# Test suites register themselves with SUITES += name and name_DIR, _TOP, _FILES, _MODULES, _DUT, _SEEDS
SUITES :=
include $(sort $(wildcard dv/unit/*/suite.mk dv/tests/*/suite.mk))

.PHONY: help lint lint-verilator lint-slang test elab synth mutants mutants-ci coverage tool-versions FORCE

help:
	@echo "make lint        Verilator -Wall and slang on $(TOP_FILES)"
	@echo "make test        every registered suite at each seed, closing with 'N passed, N failed'"
	@echo "make test-NAME   one suite ($(SUITES))"
	@echo "make elab        synthesis lint of the whole design (latches, loops, undriven, multiple drivers)"
	@echo "make mutants     every row of dv/mutants/mutants.tsv; mutants-ci: rows of joined units"
	@echo "make coverage    line and branch coverage of every suite in Verilator at one seed (outside CI)"
	@echo "make synth       whole design at 3.0 ns on the ASAP7 slow corner (outside CI)"
	@echo "make formal      SymbiYosys proofs and the same properties in simulation (outside CI)"

# Lint

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(TOP_FILES) $(MACRO_MODELS)

lint-slang:
	slang --quiet -Wextra -Werror --top $(TOP) -f $(SLANG_WAIVERS) -f $(TOP_FILES) $(MACRO_MODELS)

# Tests

# Wall-clock limit of one suite run in seconds; a suite may set its own NAME_TIMEOUT
TEST_TIMEOUT ?= 2400

define SUITE_RULES
$(1)_RUNS := $$(foreach seed,$$($(1)_SEEDS),$(BUILD)/test/$(1)/seed$$(seed))
$(BUILD)/test/$(1)/seed%/exit_code: FORCE
	@echo "run $(1) seed $$*"
	@$(SIM_COCOTB) --suite $(1) --top $$($(1)_TOP) --dut "$$($(1)_DUT)" --seed $$* \
	  --modules "$$($(1)_MODULES)" --dir $$($(1)_DIR) --out $$(@D) --timeout $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT)) -- $$($(1)_FILES)

test-$(1): $$(addsuffix /exit_code,$$($(1)_RUNS))
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $$($(1)_RUNS)
endef
$(foreach suite,$(SUITES),$(eval $(call SUITE_RULES,$(suite))))

# The Python reference model's own tests, run with pytest and summarized with the suites
MODEL_RUN := $(BUILD)/test/model/seed0
$(MODEL_RUN)/exit_code: FORCE
	@echo "run model tests"
	@rm -rf $(@D) && mkdir -p $(@D) && echo "model seed 0" > $(@D)/run.txt
	@$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests --junitxml=$(@D)/results.xml \
	  > $(@D)/sim.log 2>&1; echo $$? > $(@D)/exit_code

test-model: $(MODEL_RUN)/exit_code
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $(MODEL_RUN)

ALL_RUNS := $(foreach suite,$(SUITES),$($(suite)_RUNS)) $(MODEL_RUN)

test: $(addsuffix /exit_code,$(ALL_RUNS))
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $(ALL_RUNS)

# Synthesis lint of the whole design

elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_CMD,$(TOP),$(TOP_FILES)) 2>&1 | tee $(BUILD)/elab/elab.log

# Mutants (deliberate one-line test bugs, applied to copies under build/)

MUTANT_JOBS ?= 4

mutants:
	dv/mutants/run.sh --table dv/mutants/mutants.tsv --out $(BUILD)/mutants --jobs $(MUTANT_JOBS)

mutants-ci:
	dv/mutants/run.sh --table dv/mutants/mutants.tsv --joined dv/mutants/joined.txt --out $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS)

# Line and branch coverage in Verilator (outside CI): every suite at one seed, merged and summarized by unit

COVERAGE_SEED ?= 1
COVERAGE_JOBS ?= 4
COVERAGE_OUT := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_UNSUPPORTED := dv/coverage/unsupported.txt
COVERAGE_SKIPPED := $(shell sed -e 's/#.*//' -e 's/[[:space:]].*//' $(wildcard $(COVERAGE_UNSUPPORTED)))
COVERAGE_SUITES := $(filter-out $(COVERAGE_SKIPPED),$(SUITES))

define COVERAGE_RULES
$(COVERAGE_OUT)/$(1)/exit_code: FORCE
	@echo "coverage build and run $(1) seed $(COVERAGE_SEED)"
	@dv/scripts/coverage_suite.sh --suite $(1) --top $$($(1)_TOP) --seed $(COVERAGE_SEED) \
	  --modules "$$($(1)_MODULES)" --dir $$($(1)_DIR) --out $$(@D) --jobs $(COVERAGE_JOBS) \
	  --timeout $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT)) -- $$($(1)_FILES)
endef
$(foreach suite,$(COVERAGE_SUITES),$(eval $(call COVERAGE_RULES,$(suite))))

coverage: $(foreach suite,$(COVERAGE_SUITES),$(COVERAGE_OUT)/$(suite)/exit_code)
	@$(PYTHON) dv/scripts/coverage_report.py --out $(COVERAGE_OUT) --known $(KNOWN_ISSUES) \
	  --unsupported $(COVERAGE_UNSUPPORTED) --exclusions $(COVERAGE_EXCLUSIONS) --suites "$(SUITES)"

# Formal proofs with SymbiYosys, and the same properties as concurrent assertions in the simulator

FORMAL_OUT := $(BUILD)/formal
FORMAL_PROOFS := lh_fifo lh_rr_arb lh_ram_1r1w lh_rec_dma_srcq lh_rec_dma_intake lh_lane_route lh_ab_match lh_ptp_engine_dreq lh_tod lh_rec_dma_burst lh_rec_dma_fetch
FORMAL_JOBS ?= 2
FORMAL_SIM_FILES := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/dma/dma.f rtl/ts/ts.f rtl/match/match.f rtl/ptp/engine.f rtl/tod/tod.f \
  $(foreach proof,$(FORMAL_PROOFS),dv/formal/$(proof)_sva.sv) dv/formal/tb_lh_formal_sva.sv
FORMAL_SIM_DUT := lh_fifo lh_rr_arb lh_ram_1r1w lh_rec_dma_intake lh_lane_route lh_ab_match lh_ptp_engine_dreq lh_tod lh_rec_dma_burst lh_rec_dma_fetch
FORMAL_SIM_SEEDS := 1 2

.PHONY: formal formal-proofs formal-sim

formal:
	@status=0; \
	$(MAKE) --no-print-directory formal-proofs || status=1; \
	$(MAKE) --no-print-directory formal-sim || status=1; \
	exit $$status

formal-proofs:
	dv/formal/run.sh --out $(FORMAL_OUT) --jobs $(FORMAL_JOBS) $(FORMAL_PROOFS)

formal-sim:
	@for seed in $(FORMAL_SIM_SEEDS); do \
	  echo "run formal_sva seed $$seed"; \
	  $(SIM_COCOTB) --suite formal_sva --top tb_lh_formal_sva --dut "$(FORMAL_SIM_DUT)" --seed $$seed \
	    --modules test_lh_formal_sva --dir dv/formal --out $(FORMAL_OUT)/sim/seed$$seed \
	    --timeout $(TEST_TIMEOUT) -- $(FORMAL_SIM_FILES); \
	done
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) \
	  $(foreach seed,$(FORMAL_SIM_SEEDS),$(FORMAL_OUT)/sim/seed$(seed))

# Synthesis at the slow corner

SYNTH_TOP ?= $(TOP)
SYNTH_FILES ?= $(TOP_FILES)
SYNTH_OUT := $(BUILD)/synth/$(SYNTH_TOP)

synth:
	@mkdir -p $(SYNTH_OUT)
	$(call SYNTH_CMD,$(SYNTH_TOP),$(SYNTH_OUT),$(SDC),$(SYNTH_FILES)) 2>&1 | tee $(SYNTH_OUT)/synth.log
	$(SYNTH_REPORT) $(SYNTH_OUT)/synth.log | tee $(SYNTH_OUT)/units.txt

tool-versions:
	@$(TOOL_VERSIONS)

FORCE:
