# lappet-rx build, lint and test entry points

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

NPROC := $(shell nproc 2>/dev/null || echo 4)
export TMPDIR ?= /tmp

PYTHON ?= python3
BUILD := build
RTL := rtl

# Shipped builds, one file list each (paths inside are relative to the list)
BUILDS := lrx_top lrx_frontend lrx_backend
SIM_MACROS_F := $(RTL)/sim_macros.f
MACRO_MODULES := $(sort $(basename $(notdir $(wildcard $(RTL)/macros/*.sv))))

# Simulator settings shared by every test fragment
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
VL_BUILD_JOBS ?= 2
VL_SEED ?= 20417
# The model's run-once code (the __Slow files: construction, initial values,
# coverage points) is compiled at -O0 and everything else at -O1. The coverage
# build of the back-end model took 136 processor seconds instead of 214 with
# -CFLAGS -O1 for all, and gave the same log and coverage data at the same speed.
# The plain back-end model overrides OPT_FAST with -O2 (dv/top/backend_common.mk).
VL_MAKE_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_FLAGS ?= --assert --timing -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique -O2 \
            $(foreach opt,$(VL_MAKE_OPT),-MAKEFLAGS $(opt)) -j $(VL_BUILD_JOBS)
VL_RUN_ARGS ?= +verilator+rand+reset+2 +verilator+seed+$(VL_SEED)

# Compile cache. Verilator's makefiles compile through $(OBJCACHE), here ccache
# with its cache in the build folder. The fault rows' copies of the tree lie
# below CCACHE_BASEDIR and inherit all three settings, so ccache sees the same
# relative paths in every copy and a row takes the test bench, the run-time
# library and every model file that its fault leaves unchanged from the cache.
# No build uses -g, so the working folder is not part of the key. Set
# OBJCACHE= to compile everything afresh, as a machine without ccache does.
ifeq ($(origin OBJCACHE),undefined)
  OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
endif
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# Coverage builds add this to VL_FLAGS. Line coverage also counts each arm of
# an if or case as a branch point, which the summary reports as branches.
# Loops of more than eight iterations, such as those over the sixteen
# channels, stay loops in these builds: the instrumented code is then about a
# quarter smaller and simulates up to twice as fast, with the same points hit.
# Plain builds keep the default and unroll them, except the back-end and
# end-to-end models (dv/top/backend_common.mk, dv/top/e2e.mk).
VL_COVERAGE_FLAGS := --coverage-line --coverage-user --unroll-count 8

# Test runner settings. A simulation runs on one core, so the runner keeps one
# test per core; builds (VL_BUILD_JOBS each) overlap only at the start.
TEST_JOBS ?= $(NPROC)
TEST_TIMEOUT ?= 3600
KNOWN_ISSUES := dv/known_issues.txt
# Expected seconds of each test in make test COVERAGE=1, longest started first
TEST_DURATIONS := scripts/test_durations.txt

# Test fragments append to TESTS and define test-<name>. A fragment may also
# append a test to UNINSTRUMENTED_TESTS: make test COVERAGE=1 then measures it
# in a build without coverage instrumentation. If the fragment also defines
# cover-<name>, a shorter instance of the same test, and appends the test to
# COVER_INSTANCES, that target runs in the coverage build, gives the test's
# coverage data and must pass too (doc/verification.rst, CI time).
TESTS :=
UNINSTRUMENTED_TESTS :=
COVER_INSTANCES :=
TEST_FRAGMENTS := $(sort $(wildcard dv/unit/*/test.mk)) $(sort $(wildcard dv/top/*.mk))
include $(TEST_FRAGMENTS)

# Synthesis and other vendor tool rules
include tools/tools.mk

# Equivalence proofs of one-line faults that survived their tests
include formal/mutants/equiv.mk

.PHONY: help ci lint test coverage coverage-check formal mutants clean $(addprefix lint-,$(BUILDS))

# Proofs: one SymbiYosys job per formal/*.sby, run from formal/ into build/formal/
FORMAL_JOBS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))
# With -j the proofs start longest first, from the 'formal:<job> <seconds>'
# lines of TEST_DURATIONS; a proof not listed there starts last
FORMAL_ORDER := $(shell awk '$$1 ~ /^formal:/ { print $$2, substr($$1, 8) }' $(TEST_DURATIONS) 2>/dev/null \
  | sort -rn | cut -d' ' -f2)
FORMAL_RUN := $(filter $(FORMAL_JOBS),$(FORMAL_ORDER)) $(filter-out $(FORMAL_ORDER),$(FORMAL_JOBS))
# Proofs that make ci runs at once, beside the tests: four, or half the
# processors on a smaller machine, where the tests already keep every core busy
FORMAL_CI_JOBS ?= $(shell n=$$(( $(NPROC) / 2 )); echo $$(( n > 4 ? 4 : (n < 1 ? 1 : n) )))

formal: $(addprefix formal-,$(FORMAL_RUN))
	@echo "formal: $(words $(FORMAL_JOBS)) jobs passed"

formal-%: formal/%.sby
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	cd formal && LRX_FORMAL_MODELS=$(FORMAL_MODELS) TMPDIR=/tmp sby -f $*.sby -d ../$(BUILD)/formal/$*

# A proof and its cover job read one prepared model. Yosys runs
# formal/models/<model>.ys once into $(BUILD)/formal/models/<model>.il, and a
# job whose [files] list $$LRX_FORMAL_MODELS/<model>.il waits for it.
FORMAL_MODELS := $(abspath $(BUILD)/formal/models)
FORMAL_MODEL_USES := $(shell awk '/^\$$LRX_FORMAL_MODELS\// { job = FILENAME; \
  sub(/^.*\//, "", job); sub(/\.sby$$/, "", job); model = $$0; sub(/^.*\//, "", model); \
  print job ":" model }' formal/*.sby)
$(foreach use,$(FORMAL_MODEL_USES),$(eval formal-$(firstword $(subst :, ,$(use))): \
  $(FORMAL_MODELS)/$(lastword $(subst :, ,$(use)))))

$(FORMAL_MODELS)/%.il: formal/models/%.ys $(wildcard $(RTL)/*/*.sv formal/*.sv)
	@mkdir -p $(FORMAL_MODELS)
	cd formal && yosys -ql $(FORMAL_MODELS)/$*.log -p 'script models/$*.ys; write_rtlil $@.tmp'
	mv $@.tmp $@

# The checks CI runs on every landing. Lint, elab, the proofs, the tests (then
# coverage-check on their data) and the fault table share nothing, so they run
# side by side, each into build/ci_<step>.log. The tests and the fault rows
# share TEST_JOBS processor slots (scripts/cpu_slots.py): a freed slot goes to
# the next test first, and the fault rows fill the cores the tests leave idle.
CI_STEPS := lint elab formal test mutants

ci:
	@rm -rf $(CI_SLOTS)
	@mkdir -p $(CI_SLOTS)
	@touch $(CI_SLOTS)/tests_queued
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j$(words $(CI_STEPS)) $(addprefix ci-,$(CI_STEPS)) || status=1; \
	echo "ci: make ci took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "ci: FAILED"; exit 1; fi; \
	echo "ci: passed"

# $(call ci_step,<step>,<make targets>,<lines of the log to show when it passes>)
define ci_step
	@mkdir -p $(BUILD)
	@start=$$(date +%s); \
	if { $(2); } > $(BUILD)/ci_$(1).log 2>&1; then \
	  tail -n $(3) $(BUILD)/ci_$(1).log; \
	  echo "ci: $(1) passed in $$(( $$(date +%s) - start )) s"; \
	else \
	  cat $(BUILD)/ci_$(1).log; \
	  echo "ci: $(1) FAILED after $$(( $$(date +%s) - start )) s"; exit 1; \
	fi
endef

.PHONY: $(addprefix ci-,$(CI_STEPS))

ci-lint:
	$(call ci_step,lint,$(MAKE) --no-print-directory lint,1)

ci-elab:
	$(call ci_step,elab,$(MAKE) --no-print-directory elab,3)

ci-formal:
	$(call ci_step,formal,$(MAKE) --no-print-directory -j$(FORMAL_CI_JOBS) formal,3)

# A test run that ends early must not leave the fault rows waiting for it
CI_TEST = { $(MAKE) --no-print-directory test COVERAGE=1 CPU_SLOTS=$(CI_SLOTS) \
  || { rm -f $(CI_SLOTS)/tests_queued; false; }; } && $(MAKE) --no-print-directory coverage-check

ci-test:
	$(call ci_step,test,$(CI_TEST),1000)

ci-mutants:
	$(call ci_step,mutants,$(MAKE) --no-print-directory mutants CPU_SLOTS=$(CI_SLOTS),100)

# The processor slots of make ci
CI_SLOTS = $(BUILD)/ci_slots

# One-line RTL faults of the units whose own tests pass, from dv/mutants/mutants.tsv.
# Empty means every row of the table.
MUTANT_UNITS ?=

# Rows start longest first and each has TEST_TIMEOUT; CPU_SLOTS as for the tests.
mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(TEST_JOBS) --timeout $(TEST_TIMEOUT) \
	  --durations $(TEST_DURATIONS) $(if $(CPU_SLOTS),--slots $(CPU_SLOTS)) $(addprefix --unit ,$(MUTANT_UNITS))

help:
	@echo "Targets:"
	@echo "  ci         lint, elab, formal, test with coverage, coverage-check and mutants"
	@echo "  lint       Verilator -Wall and slang on each shipped build ($(BUILDS))"
	@echo "  test       run every registered test, pass/fail table, known issues from $(KNOWN_ISSUES)"
	@echo "  test-NAME  run one test (output on the terminal, build in $(BUILD)/NAME)"
	@echo "  coverage   line and branch coverage of the tests, summary in $(BUILD)/coverage"
	@echo "  coverage-check  thresholds and cover points on the data of make test COVERAGE=1"
	@echo "  formal     SymbiYosys proofs of formal/*.sby"
	@echo "  mutants    one-line faults of dv/mutants/mutants.tsv for MUTANT_UNITS"
	@printf '  %s\n' $(TOOLS_HELP)
	@echo "  clean      remove $(BUILD)/"
	@echo "Registered tests: $(if $(strip $(TESTS)),$(sort $(TESTS)),(none))"
	@echo "Measured without coverage in make test COVERAGE=1: $(if $(strip $(UNINSTRUMENTED_TESTS)),$(sort $(UNINSTRUMENTED_TESTS)),(none))"
	@echo "Variables: VERILATOR VL_FLAGS VL_RUN_ARGS VL_SEED VL_BUILD_JOBS TEST_JOBS TEST_TIMEOUT TESTS"
	@echo "           UNINSTRUMENTED_TESTS COVER_INSTANCES CPU_SLOTS"

# Lint
lint:
	@$(MAKE) --no-print-directory -k $(addprefix lint-,$(BUILDS))
	@echo "lint: all builds clean"

LINT_WAIVERS_VLT := $(RTL)/lint_waivers.vlt
LINT_WAIVERS_SLANG := $(RTL)/lint_waivers.slang

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint
	@for list in $(RTL)/$*.f $(SIM_MACROS_F) $(LINT_WAIVERS_VLT) $(LINT_WAIVERS_SLANG); do \
	  if [ ! -f $$list ]; then echo "lint $*: ERROR: $$list does not exist" >&2; exit 1; fi; \
	done
	@status=0; \
	echo "lint $*: verilator --lint-only -Wall"; \
	$(VERILATOR) --lint-only -Wall --top-module $* $(LINT_WAIVERS_VLT) \
	  -F $(RTL)/$*.f -F $(SIM_MACROS_F) > $(BUILD)/lint/$*.verilator.log 2>&1 || status=1; \
	cat $(BUILD)/lint/$*.verilator.log; \
	echo "lint $*: slang"; \
	slang --top $* -Werror -f $(LINT_WAIVERS_SLANG) \
	  -F $(RTL)/$*.f -F $(SIM_MACROS_F) > $(BUILD)/lint/$*.slang.log 2>&1 || status=1; \
	cat $(BUILD)/lint/$*.slang.log; \
	if [ $$status -ne 0 ]; then echo "lint $*: FAILED" >&2; exit 1; fi; \
	echo "lint $*: clean"

# Tests
# CPU_SLOTS: a folder of processor slots shared with the fault runner (make ci sets it)
CPU_SLOTS ?=
RUN_TESTS = $(PYTHON) scripts/run_tests.py --make "$(MAKE)" --jobs $(TEST_JOBS) \
            --timeout $(TEST_TIMEOUT) --known $(KNOWN_ISSUES) --durations $(TEST_DURATIONS) \
            $(if $(CPU_SLOTS),--slots $(CPU_SLOTS))

# COVERAGE=1 builds every test with coverage and keeps its data for coverage-check
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
TEST_COVERAGE_ARGS = --coverage-dir $(BUILD)/coverage/data --run-args "$(VL_RUN_ARGS)" \
                     --set "VL_FLAGS=$(VL_FLAGS) $(VL_COVERAGE_FLAGS)" \
                     --uninstrumented "$(sort $(UNINSTRUMENTED_TESTS))" --cover-instances "$(sort $(COVER_INSTANCES))"
endif

test:
	@if [ "$(COVERAGE)" = 1 ]; then rm -rf $(BUILD)/coverage; mkdir -p $(BUILD)/coverage/data; fi
	@$(RUN_TESTS) --build $(BUILD) $(TEST_COVERAGE_ARGS) $(sort $(TESTS))

# Thresholds on the data of the last coverage run. The macro models are the
# project's simulation stand-ins for the RAM macros, not design RTL.
COVERAGE_MIN := 90

coverage-check:
	@$(PYTHON) scripts/coverage_summary.py --verilator-coverage $(VERILATOR_COVERAGE) \
	  --out $(BUILD)/coverage --rtl $(RTL) --exclude $(RTL)/macros \
	  --min-line $(COVERAGE_MIN) --min-branch $(COVERAGE_MIN) --cover-points \
	  --known-cover dv/known_cover_points.txt \
	  $(BUILD)/coverage/data

# Coverage: the tests rebuilt with coverage, merged, summarized per RTL file
coverage:
	@rm -rf $(BUILD)/coverage
	@mkdir -p $(BUILD)/coverage/data
	@$(RUN_TESTS) --build $(BUILD) --log-dir $(BUILD)/coverage/logs \
	  --coverage-dir $(BUILD)/coverage/data --run-args "$(VL_RUN_ARGS)" --no-fail \
	  --set "VL_FLAGS=$(VL_FLAGS) $(VL_COVERAGE_FLAGS)" $(sort $(TESTS))
	@$(PYTHON) scripts/coverage_summary.py --verilator-coverage $(VERILATOR_COVERAGE) \
	  --out $(BUILD)/coverage --rtl $(RTL) $(BUILD)/coverage/data

clean:
	rm -rf $(BUILD)
