# Shared simulation model of the back-end tests (dv/backend), built once under a lock
#
# The back-end measurements (accuracy, acquisition, latency, load) run at their
# stated sizes, so make test COVERAGE=1 measures them in the plain build
# (UNINSTRUMENTED_TESTS in each fragment). Two of them, backend_acquisition and
# backend_latency_loaded, also run a shorter instance in the coverage build,
# cover-<name> (COVER_INSTANCES): the same scenario, ended after its first
# BACKEND_COVER_CYCLES cycles with the harness's +stop knob. The harness writes
# the coverage data also when it stops there. The instance passes when no check
# of the harness and no assertion failed up to that cycle (the figures are
# checked by the full-size run). Together with the instrumented back-end tests
# these two hit every line, branch and cover point of the back-end testbench that
# the instances of accuracy, load and latency hit (the Verification document,
# section Tests measured without coverage instrumentation).

# The plain model runs the long measurements, so its per-cycle code is compiled
# at -O2 (a later OPT_FAST overrides the one in VL_FLAGS). It simulates about
# 14 % faster for about 100 processor seconds more build. The coverage model
# keeps the flags of VL_FLAGS.
#
# The plain model also keeps the loops over the sixteen channels rolled, as the
# coverage builds do. With the canceller its unrolled per-cycle code and state
# no longer fit in a core's 512 KB second-level cache, and it ran 1.8 times
# slower than with the loops rolled. A cache simulation of the unrolled model
# gave 179 million instruction misses in the second level per 50,000 cycles,
# against 1.2 million with the loops rolled.
BACKEND_VL_FLAGS := $(if $(findstring --coverage,$(VL_FLAGS)),$(VL_FLAGS),$(VL_FLAGS) -MAKEFLAGS OPT_FAST=-O2 --unroll-count 8)

# One model per set of simulator flags, so that a coverage build never reuses a
# plain one and the plain and coverage builds of one make ci run side by side
BACKEND_SIM_DIR := build/backend_sim/$(shell echo '$(BACKEND_VL_FLAGS)' | md5sum | cut -c1-8)
BACKEND_SIM := $(BACKEND_SIM_DIR)/sim
BACKEND_HARNESS := dv/backend/tb_backend.cpp dv/backend/backend_bench.cpp
BACKEND_DEPS := $(BACKEND_HARNESS) dv/backend/backend_bench.h dv/backend/tb_lrx_backend_wrap.sv \
  dv/sim_settings.vlt rtl/lrx_backend.f $(wildcard rtl/pkg/*.sv rtl/common/*.sv rtl/backend/*.sv rtl/macros/*.sv)
BACKEND_CASES := $(PYTHON) dv/backend/make_cases.py

.PHONY: backend-sim

# Every back-end test needs the same model, and the test runner starts them in parallel
backend-sim:
	@mkdir -p $(BACKEND_SIM_DIR)
	@flock $(BACKEND_SIM_DIR)/.lock $(MAKE) --no-print-directory $(BACKEND_SIM)

# $(call backend_build,<more Verilator options>)
backend_build = $(VERILATOR) $(BACKEND_VL_FLAGS) --cc --exe --build --top-module tb_lrx_backend_wrap \
  dv/sim_settings.vlt -F rtl/lrx_backend.f -F rtl/sim_macros.f dv/backend/tb_lrx_backend_wrap.sv \
  $(BACKEND_HARNESS) -CFLAGS -I$(CURDIR)/dv/backend --Mdir $(BACKEND_SIM_DIR) $(1)

# The plain model is compiled with profile feedback. A first build with
# -fprofile-generate runs the first BACKEND_PROFILE_CYCLES cycles of the
# accuracy case, and the model is then compiled again from the profile that
# run wrote, which makes the measurements about a tenth faster. The objects
# are removed between the builds, because make would keep them, and so is an
# old profile, which the compiler would refuse for changed sources.
BACKEND_PROFILE_CYCLES ?= 1000000
BACKEND_PROFILE := $(BACKEND_SIM_DIR)/profile
BACKEND_PROFILE_RUN_ARGS := $(filter-out +verilator+coverage+file+%,$(VL_RUN_ARGS))

$(BACKEND_SIM): $(BACKEND_DEPS)
ifneq ($(findstring --coverage,$(BACKEND_VL_FLAGS)),)
	$(call backend_build,-o sim)
else
	rm -rf $(BACKEND_SIM_DIR)/*.gcda $(BACKEND_SIM_DIR)/*.o $(BACKEND_SIM_DIR)/*.gch $(BACKEND_SIM_DIR)/*.a
	$(call backend_build,-CFLAGS -fprofile-generate -LDFLAGS -fprofile-generate -o profile)
	$(BACKEND_CASES) accuracy --out $(BACKEND_PROFILE)_case
	$(BACKEND_PROFILE) $(BACKEND_PROFILE_RUN_ARGS) +stop=$(BACKEND_PROFILE_CYCLES) +case=$(BACKEND_PROFILE)_case \
	  > $(BACKEND_PROFILE).log 2>&1 || true
	@grep -q "^stopped at cycle $(BACKEND_PROFILE_CYCLES) as asked" $(BACKEND_PROFILE).log \
	  || { cat $(BACKEND_PROFILE).log; echo "FAIL: the profile run of the back-end model did not reach its stop"; exit 1; }
	rm -f $(BACKEND_SIM_DIR)/*.o $(BACKEND_SIM_DIR)/*.gch $(BACKEND_SIM_DIR)/*.a
	$(call backend_build,-CFLAGS -fprofile-use -CFLAGS -fprofile-partial-training -CFLAGS -Wno-missing-profile -o sim)
endif

# Cycles of a coverage instance: some frames of every scenario past its lead.
# Both instances hit the same lines, branches and cover points at 3,000,000 as
# at 4,000,000, and lose FIFO pointer wraps at 2,000,000.
BACKEND_COVER_CYCLES ?= 3000000

# $(call backend_cover_run,<case folder>[,<name>]) runs the first
# BACKEND_COVER_CYCLES cycles of a case. A case shorter than that runs to its end
# and its own verdict. A test with several cases names each, so that each writes
# its own coverage file (<test>_<name>.dat) instead of overwriting the last one.
backend_cover_args = $(if $(1),$(patsubst +verilator+coverage+file+%.dat,+verilator+coverage+file+%_$(1).dat,$(VL_RUN_ARGS)),$(VL_RUN_ARGS))

define backend_cover_run
	$(BACKEND_SIM) $(call backend_cover_args,$(2)) +stop=$(BACKEND_COVER_CYCLES) +case=$(1) > $(1)/cover.log 2>&1 || true
	@cat $(1)/cover.log
	@if grep -q -E "ERROR|^ *FAIL|%Error|%Fatal|Assertion failed" $(1)/cover.log; then \
	  echo "FAIL: coverage instance $(1): a check failed in its first $(BACKEND_COVER_CYCLES) cycles"; exit 1; \
	elif grep -q -E "^stopped at cycle $(BACKEND_COVER_CYCLES) as asked|^PASS|^harness checks passed" $(1)/cover.log; then \
	  echo "PASS"; \
	else \
	  echo "FAIL: coverage instance $(1) ended without a verdict"; exit 1; \
	fi
endef
