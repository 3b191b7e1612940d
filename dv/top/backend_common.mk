# Shared simulation model of the back-end tests (dv/backend), built once under a lock

BACKEND_SIM_DIR := build/backend_sim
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
