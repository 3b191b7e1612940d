# Shared simulation model of the back-end tests (dv/backend), built once under a lock
#
# The back-end tests are measurements at their stated sizes, so make test
# COVERAGE=1 runs them in the plain build (UNINSTRUMENTED_TESTS in each
# fragment). They have no coverage instance (COVER_INSTANCES, cover-<name>):
# the harness dv/backend/tb_backend.cpp does not write coverage data, so an
# instrumented run of them adds nothing to the coverage. Once it does, a
# fragment can add a cover-<name> target with a shorter instance of its test.

# One model per set of simulator flags, so that a coverage build never reuses a
# plain one and the plain and coverage builds of one make ci run side by side
BACKEND_SIM_DIR := build/backend_sim/$(shell echo '$(VL_FLAGS)' | md5sum | cut -c1-8)
BACKEND_SIM := $(BACKEND_SIM_DIR)/sim
BACKEND_HARNESS := dv/backend/tb_backend.cpp dv/backend/backend_bench.cpp
BACKEND_DEPS := $(BACKEND_HARNESS) dv/backend/backend_bench.h dv/backend/tb_lrx_backend_wrap.sv \
  rtl/lrx_backend.f $(wildcard rtl/pkg/*.sv rtl/common/*.sv rtl/backend/*.sv rtl/macros/*.sv)
BACKEND_CASES := $(PYTHON) dv/backend/make_cases.py

.PHONY: backend-sim

# Every back-end test needs the same model, and the test runner starts them in parallel
backend-sim:
	@mkdir -p $(BACKEND_SIM_DIR)
	@flock $(BACKEND_SIM_DIR)/.lock $(MAKE) --no-print-directory $(BACKEND_SIM)

$(BACKEND_SIM): $(BACKEND_DEPS)
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module tb_lrx_backend_wrap \
	  -F rtl/lrx_backend.f -F rtl/sim_macros.f dv/backend/tb_lrx_backend_wrap.sv \
	  $(BACKEND_HARNESS) -CFLAGS -I$(CURDIR)/dv/backend --Mdir $(BACKEND_SIM_DIR) -o sim
