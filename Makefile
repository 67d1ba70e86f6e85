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
SYNTH_SDC := syn/synth_whole.sdc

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

.PHONY: help lint lint-verilator lint-slang test test-order test-verilator-suites elab synth gls mutants mutants-ci coverage tool-versions FORCE

help:
	@echo "make lint        Verilator -Wall and slang on $(TOP_FILES)"
	@echo "make test        every registered suite at each seed, closing with 'N passed, N failed'"
	@echo "make test-NAME   one suite ($(SUITES))"
	@echo "make test-verilator-suites  the suites run in Verilator ($(SWITCHED_SUITES)); SIM_VERILATOR=no runs them"
	@echo "                 (and in make test, test-NAME) on the simulator of tools/ instead"
	@echo "make elab        synthesis lint of the whole design, failing on any warning not waived"
	@echo "make mutants     every row of dv/mutants/mutants.tsv; mutants-ci: rows of joined units"
	@echo "make coverage    line and branch coverage in Verilator at one seed, less the suites in dv/coverage/unsupported.txt"
	@echo "make synth       whole design at 3.0 ns on the ASAP7 slow corner, failing on negative slack and warning of a"
	@echo "                 unit under $(SYNTH_MARGIN) ps (outside CI)"
	@echo "make gls         gate-level test of the synthesized block, started from X (outside CI)"
	@echo "make formal      SymbiYosys proofs and the same properties in simulation"
	@echo "make formal-planted  deliberate test bugs that the newer proofs must fail on (outside CI)"
	@echo "make pnr         place and route of every unit at both corners, with equivalence (outside CI)"

# Lint

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(TOP_FILES) $(MACRO_MODELS)

lint-slang:
	slang --quiet -Wextra -Werror --top $(TOP) -f $(SLANG_WAIVERS) -f $(TOP_FILES) $(MACRO_MODELS)

# Tests

# Wall-clock limit of one suite run in seconds; a suite may set its own NAME_TIMEOUT
TEST_TIMEOUT ?= 2400

# One test of a suite at chosen seeds, as the mutant runner uses it: make test-NAME TEST=module.test SEEDS=1
TEST ?=
SEEDS ?=
TEST_MODULE = $(firstword $(subst ., ,$(TEST)))
TEST_FILTER = $(if $(TEST),^$(subst .,\.,$(TEST))$$)

# Simulator of each suite. A suite whose suite.mk sets NAME_SIM := verilator runs in Verilator's compiled form,
# with assertions on and every variable randomized at start from the seed (dv/scripts/verilator_suite.sh); all
# others run on the simulator of tools/ (SIM_COCOTB). SIM_VERILATOR=no runs those suites on the simulator of tools/
# as well, as a release does: make test-verilator-suites SIM_VERILATOR=no runs only them.
SIM_VERILATOR ?= yes
$(if $(filter-out yes no,$(SIM_VERILATOR)),$(error SIM_VERILATOR must be yes or no, not '$(SIM_VERILATOR)'))
$(foreach suite,$(SUITES),$(if $(filter-out verilator,$($(suite)_SIM)),\
  $(error $(suite)_SIM must be verilator or unset, not '$($(suite)_SIM)')))
SWITCHED_SUITES := $(strip $(foreach suite,$(SUITES),$(if $($(suite)_SIM),$(suite))))
VERILATOR_SUITES := $(if $(filter yes,$(SIM_VERILATOR)),$(SWITCHED_SUITES))

# Verilator builds: suites with the same top and files share one, named after the first of them in the list given.
# The C++ compile takes its jobs from -j (or VERILATOR_BUILD_JOBS outside a parallel make).
VERILATOR_BUILD_JOBS ?= 2
VERILATOR_TEST_OUT := $(BUILD)/test/verilator
build_key = $($(1)_TOP) $($(1)_FILES)
same_text = $(and $(findstring $(1),$(2)),$(findstring $(2),$(1)))
# $(call shared_build,suite,suites that may share it)
shared_build = $(firstword $(foreach other,$(2),$(if \
  $(call same_text,$(call build_key,$(other)),$(call build_key,$(1))),$(other))))
VERILATOR_TEST_BUILDS := $(sort $(foreach suite,$(VERILATOR_SUITES),\
  $(call shared_build,$(suite),$(VERILATOR_SUITES))))

define VERILATOR_TEST_BUILD_RULES
$(VERILATOR_TEST_OUT)/$(1)/status: FORCE
	@echo "Verilator build $$($(1)_TOP) for $$(strip $$(foreach suite,$(VERILATOR_SUITES),$$(if \
	  $$(filter $(1),$$(call shared_build,$$(suite),$(VERILATOR_SUITES))),$$(suite))))"
	+@dv/scripts/verilator_suite.sh build --top $$($(1)_TOP) --out $$(@D) --jobs $(VERILATOR_BUILD_JOBS) -- $$($(1)_FILES)
endef
$(foreach build,$(VERILATOR_TEST_BUILDS),$(eval $(call VERILATOR_TEST_BUILD_RULES,$(build))))

define SUITE_RULES
$(1)_RUNS := $$(foreach seed,$$(or $$(SEEDS),$$($(1)_SEEDS)),$(BUILD)/test/$(1)/seed$$(seed))
ifeq ($(filter $(1),$(VERILATOR_SUITES)),)
$(BUILD)/test/$(1)/seed%/exit_code: FORCE
	@echo "run $(1) seed $$*$$(if $$(TEST), $$(TEST))"
	@COCOTB_TEST_FILTER='$$(TEST_FILTER)' $(SIM_COCOTB) --suite $(1) --top $$($(1)_TOP) --dut "$$($(1)_DUT)" \
	  --seed $$* --modules "$$(or $$(TEST_MODULE),$$($(1)_MODULES))" --dir $$($(1)_DIR) --out $$(@D) \
	  --timeout $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT)) -- $$($(1)_FILES)
else
$(BUILD)/test/$(1)/seed%/exit_code: $(VERILATOR_TEST_OUT)/$(call shared_build,$(1),$(VERILATOR_SUITES))/status FORCE
	@echo "run $(1) seed $$* in Verilator$$(if $$(TEST), $$(TEST))"
	@COCOTB_TEST_FILTER='$$(TEST_FILTER)' dv/scripts/verilator_suite.sh run --suite $(1) --top $$($(1)_TOP) \
	  --build $$(<D) --seed $$* --modules "$$(or $$(TEST_MODULE),$$($(1)_MODULES))" --dir $$($(1)_DIR) --out $$(@D) \
	  --timeout $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT))
endif

test-$(1): $$(addsuffix /exit_code,$$($(1)_RUNS))
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $$($(1)_RUNS)
endef
$(foreach suite,$(SUITES),$(eval $(call SUITE_RULES,$(suite))))

# The Python reference model's own tests, run with pytest and summarized with the suites
MODEL_RUN := $(BUILD)/test/model/seed0
$(MODEL_RUN)/exit_code: FORCE
	@echo "run model tests"
	@rm -rf $(@D) && mkdir -p $(@D) && echo "model seed 0" > $(@D)/run.txt
	@TIMEFORMAT='wall %R user %U sys %S'; code=0; \
	{ time $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests --junitxml=$(@D)/results.xml \
	  > $(@D)/sim.log 2>&1; } 2> $(@D)/time.txt || code=$$?; echo $$code > $(@D)/exit_code

test-model: $(MODEL_RUN)/exit_code
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $(MODEL_RUN)

# Longest runs first, because make starts prerequisites in the order given and the last long run to start sets
# the end of a parallel run. Suites with a wall-clock limit of their own (the closed-loop runs) go first, then
# the other suites of the whole design, then the unit suites. The closed-loop runs wait for their Verilator build,
# which thus starts first. In Verilator the target 3 run (sync_var) and the target 2 runs (sync) are the longest,
# then the step cases and the lock case, and the reset run takes half as long (build page).
FIRST_SUITES := sync_var sync system_steps system
LONG_SUITES := $(foreach suite,$(FIRST_SUITES),$(filter $(suite),$(SUITES))) \
  $(filter-out $(FIRST_SUITES),$(foreach suite,$(SUITES),$(if $($(suite)_TIMEOUT),$(suite))))
DESIGN_SUITES := $(foreach suite,$(SUITES),$(if $(filter $(TOP_FILES),$($(suite)_FILES)),$(suite)))
ORDERED_SUITES := $(LONG_SUITES) $(filter-out $(LONG_SUITES),$(DESIGN_SUITES)) \
  $(filter-out $(LONG_SUITES) $(DESIGN_SUITES),$(SUITES))

ALL_RUNS := $(foreach suite,$(ORDERED_SUITES),$($(suite)_RUNS)) $(MODEL_RUN)

test: $(addsuffix /exit_code,$(ALL_RUNS))
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $(ALL_RUNS)

test-order:
	@echo $(ALL_RUNS)

# The suites that set NAME_SIM := verilator, longest first, in the form that SIM_VERILATOR chooses
SWITCHED_RUNS := $(foreach suite,$(filter $(SWITCHED_SUITES),$(ORDERED_SUITES)),$($(suite)_RUNS))
test-verilator-suites: $(addsuffix /exit_code,$(SWITCHED_RUNS))
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $(SWITCHED_RUNS)

# Synthesis lint of the whole design

elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_CMD,$(TOP),$(TOP_FILES)) 2>&1 | tee $(BUILD)/elab/elab.log
	@$(ELAB_CHECK) $(BUILD)/elab/elab.log

# Mutants (deliberate one-line test bugs, applied to copies under build/)

# The runner takes its job slots from this make's -j, so the mutant rows share them with everything else
mutants:
	+dv/mutants/run.sh --table dv/mutants/mutants.tsv --out $(BUILD)/mutants

mutants-ci:
	+dv/mutants/run.sh --table dv/mutants/mutants.tsv --joined dv/mutants/joined.txt --out $(BUILD)/mutants --no-reprove

# Line and branch coverage in Verilator: every suite at one seed, less the unsupported ones, merged and summarized by unit

COVERAGE_SEED ?= 1
COVERAGE_OUT := $(BUILD)/coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_UNSUPPORTED := dv/coverage/unsupported.txt
COVERAGE_SKIPPED := $(shell sed -e 's/#.*//' -e 's/[[:space:]].*//' $(wildcard $(COVERAGE_UNSUPPORTED)))
COVERAGE_SUITES := $(filter-out $(COVERAGE_SKIPPED),$(ORDERED_SUITES))

# Suites with the same top and files share one build, named after the first of them, as in make test. The C++
# compile takes its jobs from -j (or VERILATOR_BUILD_JOBS outside a parallel make).
coverage_build = $(call shared_build,$(1),$(COVERAGE_SUITES))
COVERAGE_BUILDS := $(sort $(foreach suite,$(COVERAGE_SUITES),$(call coverage_build,$(suite))))

define COVERAGE_BUILD_RULES
$(COVERAGE_OUT)/build/$(1)/status: FORCE
	@echo "coverage build $$($(1)_TOP) for $$(strip $$(foreach suite,$(COVERAGE_SUITES),$$(if \
	  $$(filter $(1),$$(call coverage_build,$$(suite))),$$(suite))))"
	+@dv/scripts/coverage_suite.sh build --top $$($(1)_TOP) --out $$(@D) --jobs $(VERILATOR_BUILD_JOBS) -- $$($(1)_FILES)
endef
$(foreach build,$(COVERAGE_BUILDS),$(eval $(call COVERAGE_BUILD_RULES,$(build))))

define COVERAGE_RULES
$(COVERAGE_OUT)/$(1)/exit_code: $(COVERAGE_OUT)/build/$(call coverage_build,$(1))/status
	@echo "coverage run $(1) seed $(COVERAGE_SEED)"
	@dv/scripts/coverage_suite.sh run --suite $(1) --top $$($(1)_TOP) --build $$(<D) --seed $(COVERAGE_SEED) \
	  --modules "$$($(1)_MODULES)" --dir $$($(1)_DIR) --out $$(@D) \
	  --timeout $$(or $$($(1)_TIMEOUT),$(TEST_TIMEOUT))
endef
$(foreach suite,$(COVERAGE_SUITES),$(eval $(call COVERAGE_RULES,$(suite))))

coverage: $(foreach suite,$(COVERAGE_SUITES),$(COVERAGE_OUT)/$(suite)/exit_code)
	@$(PYTHON) dv/scripts/coverage_report.py --out $(COVERAGE_OUT) --known $(KNOWN_ISSUES) \
	  --unsupported $(COVERAGE_UNSUPPORTED) --exclusions $(COVERAGE_EXCLUSIONS) --suites "$(SUITES)"

# Formal proofs with SymbiYosys, and the same properties as concurrent assertions in the simulator

FORMAL_OUT := $(BUILD)/formal
FORMAL_PROOFS := lh_fifo lh_rr_arb lh_ram_1r1w lh_rec_dma_srcq lh_rec_dma_intake lh_lane_route lh_ab_match lh_ptp_engine_dreq lh_tod \
  lh_msg_stamp lh_hist lh_rec_dma_burst lh_rec_dma_fetch lh_rec_dma_cpl
FORMAL_PROOFS += lh_rec_dma lh_rec_dma_ramq lh_rec_dma_e2e
FORMAL_PROOFS += lh_ptp_parse lh_ts_tx
FORMAL_PROOFS += lh_csr_axil
FORMAL_PROOFS += lh_ptp_pdelay_req lh_ptp_pdelay_resp
# Proofs that have no concurrent copy in the simulation harness yet (known issues page)
FORMAL_NO_SIM := lh_csr_axil lh_ptp_pdelay_resp
FORMAL_JOBS ?= 1
# Tasks that CI leaves to make formal, to keep its run within the two-core limit: cover tasks whose
# properties CI still proves, of more than half a minute of CPU each, and the larger sizes of proofs that CI runs
# at a smaller size (known issues page)
FORMAL_SKIP ?=
FORMAL_CI_SKIP := lh_rec_dma_e2e:cover_records lh_rec_dma_e2e:cover_ring lh_rec_dma_e2e:cover_ring4 lh_ts_tx:cover
FORMAL_CI_SKIP += lh_ab_match:cover lh_rec_dma_burst:cover lh_ptp_parse:cover
FORMAL_CI_SKIP += lh_ram_1r1w:tile64x64_deep lh_rec_dma_e2e:ring4 lh_rec_dma_ramq:d8
# Tasks that fail on a known weakness of the RTL (known issues page). CI leaves them out, make formal runs them
# and fails until the RTL is mended.
FORMAL_KNOWN_FAIL :=
FORMAL_CI_SKIP += $(FORMAL_KNOWN_FAIL)
FORMAL_SIM_FILES := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/dma/dma.f rtl/ts/ts.f rtl/match/match.f rtl/ptp/engine.f rtl/ptp/parse.f rtl/ptp/tstx.f rtl/tod/tod.f \
  rtl/hist/hist.f dv/formal/lh_follow_sva.sv \
  $(foreach proof,$(filter-out $(FORMAL_NO_SIM),$(FORMAL_PROOFS)),dv/formal/$(proof)_sva.sv) \
  dv/formal/tb_lh_formal_sva.sv
FORMAL_SIM_DUT := lh_fifo lh_rr_arb lh_ram_1r1w lh_rec_dma_intake lh_lane_route lh_ab_match lh_ptp_engine_dreq lh_tod lh_msg_stamp lh_hist \
  lh_rec_dma_burst lh_rec_dma_fetch lh_rec_dma_cpl
FORMAL_SIM_DUT += lh_rec_dma
FORMAL_SIM_DUT += lh_ptp_parse lh_ts_tx
FORMAL_SIM_DUT += lh_ptp_pdelay_req
FORMAL_SIM_SEEDS := 1 2

.PHONY: formal formal-ci formal-proofs formal-sim formal-planted

formal:
	@status=0; \
	$(MAKE) --no-print-directory formal-proofs || status=1; \
	$(MAKE) --no-print-directory formal-sim || status=1; \
	exit $$status

formal-ci:
	@$(MAKE) --no-print-directory formal FORMAL_SKIP="$(FORMAL_CI_SKIP)"

# Each proof is a job of its own, with its tasks one after another, so the proofs take their slots from -j
$(FORMAL_OUT)/proofs/%/summary.txt: FORCE
	@echo "prove $*"
	@rm -rf $(FORMAL_OUT)/proofs/$* && mkdir -p $(FORMAL_OUT)/proofs
	@dv/formal/run.sh --out $(FORMAL_OUT)/proofs/$* --jobs $(FORMAL_JOBS) --skip "$(FORMAL_SKIP)" $* \
	  > $(FORMAL_OUT)/proofs/$*.log 2>&1 || true

formal-proofs: $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_OUT)/proofs/$(proof)/summary.txt)
	@passed=0; failed=0; skipped=0; all=$(FORMAL_OUT)/summary.txt; \
	printf '%-20s %-12s %-8s %s\n' proof task result seconds > $$all; \
	for proof in $(FORMAL_PROOFS); do \
	  summary=$(FORMAL_OUT)/proofs/$$proof/summary.txt; \
	  if [[ ! -s $$summary ]] || [[ $$(tail -n +2 $$summary | wc -l) -eq 0 ]]; then \
	    printf '%-20s %-12s %-8s %s\n' $$proof - MISSING - >> $$all; failed=$$((failed + 1)); \
	    echo "$$proof: no task results, see $(FORMAL_OUT)/proofs/$$proof.log"; continue; \
	  fi; \
	  tail -n +2 $$summary >> $$all; \
	  passed=$$((passed + $$(tail -n +2 $$summary | awk '$$3 == "PASS"' | wc -l))); \
	  skipped=$$((skipped + $$(tail -n +2 $$summary | awk '$$3 == "SKIPPED"' | wc -l))); \
	  failed=$$((failed + $$(tail -n +2 $$summary | awk '$$3 != "PASS" && $$3 != "SKIPPED"' | wc -l))); \
	done; \
	cat $$all; \
	echo "formal: $$passed passed, $$failed failed, $$skipped skipped"; \
	[[ -z "$(FORMAL_SKIP)" ]] || echo "formal: skipped by request, make formal runs them: $(FORMAL_SKIP)"; \
	[[ $$failed -eq 0 ]]

# Deliberate test bugs against the newer proofs, each on its own copy of the RTL (outside CI)
formal-planted:
	@dv/formal/planted.sh --out $(FORMAL_OUT)/planted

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

# Setup slack in ps under which a unit is warned of, an early warning for layout
SYNTH_MARGIN := 150

synth:
	@mkdir -p $(SYNTH_OUT)
	$(call SYNTH_CMD,$(SYNTH_TOP),$(SYNTH_OUT),$(SDC),$(SYNTH_FILES),$(SYNTH_SDC)) 2>&1 | tee $(SYNTH_OUT)/synth.log
	$(SYNTH_REPORT) --margin $(SYNTH_MARGIN) $(SYNTH_OUT)/synth.log | tee $(SYNTH_OUT)/units.txt

# Gate-level test of the synthesized block, started from X. GLS_NETLIST may name a netlist made elsewhere.

GLS_OUT := $(BUILD)/gls
GLS_NETLIST ?= $(GLS_OUT)/$(TOP).v
RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f')
include dv/tests/gls/gls.mk
gls_RUNS := $(foreach seed,$(gls_SEEDS),$(GLS_OUT)/seed$(seed))

# The netlist is copied out only once synthesis has ended well, so a failed run leaves none behind
$(GLS_OUT)/$(TOP).v: $(RTL_SOURCES) $(SDC) $(SYNTH_SDC) tools/synth.tcl
	@mkdir -p $(GLS_OUT)/synth
	$(call SYNTH_CMD,$(TOP),$(GLS_OUT)/synth,$(SDC),$(TOP_FILES),$(SYNTH_SDC)) > $(GLS_OUT)/synth/synth.log 2>&1
	cp $(GLS_OUT)/synth/$(TOP).v $@

gls: $(GLS_NETLIST)
	@for seed in $(gls_SEEDS); do \
	  echo "run gls seed $$seed on $(GLS_NETLIST)"; \
	  $(SIM_COCOTB) --netlist --suite gls --top $(gls_TOP) --seed $$seed --modules "$(gls_MODULES)" \
	    --dir $(gls_DIR) --out $(GLS_OUT)/seed$$seed --timeout $(gls_TIMEOUT) -- $(gls_FILES) $(GLS_NETLIST); \
	done
	@$(PYTHON) dv/scripts/summarize_results.py --known $(KNOWN_ISSUES) $(gls_RUNS)

# Place and route unit by unit at both corners (outside CI)
#
# Each entry names a layout, its top module and its parameters. Units past 40,000 cells are laid out at a
# smaller size (lh_hist, lh_rec_dma), and the hard ones go first. The record writer's sub-units are laid out
# on their own as well, at full size.

PNR_OUT := $(BUILD)/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 1
PNR_UNITS := lh_ab_match lh_rec_dma lh_rec_dma_intake lh_servo lh_ptp_engine lh_csr lh_rec_dma_cpl lh_hist \
  lh_msg_stamp lh_ts_tx lh_tod lh_ts_rx_feed lh_ts_rx_timing lh_ptp_parse lh_rec_dma_burst lh_rec_dma_fetch \
  lh_rec_dma_ramq lh_lane_route lh_pps
lh_ab_match_PARAMS := FEED 0
lh_hist_PARAMS := FEED 0 CNT_W 20
lh_rec_dma_PARAMS := MATCH_QUEUE_DEPTH 4 MAIN_FIFO_DEPTH 16 DATA_BURSTS 8
lh_ts_rx_feed_TOP := lh_ts_rx
lh_ts_rx_feed_PARAMS := FEED 1
lh_ts_rx_timing_TOP := lh_ts_rx
lh_ts_rx_timing_PARAMS := FEED 0
PNR_INPUTS := $(shell find rtl -name '*.sv' -o -name '*.f') syn/config.mk syn/constraints.sdc $(wildcard syn/*.tcl)

define PNR_RULES
$(1)_TOP ?= $(1)
$(PNR_OUT)/$(1)/unit.done: $(PNR_INPUTS)
	@rm -f $$@
	$$(call PNR_UNIT_CMD,$$($(1)_TOP),$$(@D),$(PNR_CORES),$$($(1)_PARAMS))
	@touch $$@
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call PNR_RULES,$(unit))))

.PHONY: pnr pnr-units

pnr-units: $(foreach unit,$(PNR_UNITS),$(PNR_OUT)/$(unit)/unit.done)

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-units || status=1; \
	$(PYTHON) syn/pnr_table.py --out $(PNR_OUT) $(foreach unit,$(PNR_UNITS),$(unit):$($(unit)_TOP)) \
	  | tee $(PNR_OUT)/table.txt || status=1; \
	$(MAKE) --no-print-directory gls || status=1; \
	exit $$status

tool-versions:
	@$(TOOL_VERSIONS)

FORCE:
