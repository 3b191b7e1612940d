# Shared simulation model of the symbol-path chain tests (dv/chain), built once under a lock

# One model per set of simulator flags, so a coverage build never reuses a plain one
CHAIN_SIM_DIR := build/chain_sim/$(shell echo '$(VL_FLAGS)' | md5sum | cut -c1-8)
CHAIN_SIM := $(CHAIN_SIM_DIR)/sim
CHAIN_MODEL := $(addprefix dv/model/,lrx_common.cpp lrx_matched_filter.cpp lrx_burst_detect.cpp \
  lrx_timing.cpp lrx_detector.cpp)
CHAIN_HARNESS := dv/chain/tb_chain.cpp dv/chain/chain_reference.cpp
CHAIN_DEPS := $(CHAIN_HARNESS) $(CHAIN_MODEL) dv/chain/chain_reference.h dv/chain/tb_lrx_chain_wrap.sv \
  dv/model/lrx_model.h dv/model/lrx_tables.h rtl/lrx_backend.f \
  $(wildcard rtl/pkg/*.sv rtl/common/*.sv rtl/backend/*.sv rtl/macros/*.sv)
CHAIN_CASES := $(PYTHON) dv/chain/make_chain_cases.py

.PHONY: chain-sim

# The test runner starts the chain tests in parallel, and they share one model
chain-sim:
	@mkdir -p $(CHAIN_SIM_DIR)
	@flock $(CHAIN_SIM_DIR)/.lock $(MAKE) --no-print-directory $(CHAIN_SIM)

$(CHAIN_SIM): $(CHAIN_DEPS)
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module tb_lrx_chain_wrap \
	  -F rtl/lrx_backend.f -F rtl/sim_macros.f dv/chain/tb_lrx_chain_wrap.sv \
	  $(addprefix $(CURDIR)/,$(CHAIN_HARNESS) $(CHAIN_MODEL)) \
	  -CFLAGS -I$(CURDIR)/dv/chain -CFLAGS -I$(CURDIR)/dv/model --Mdir $(CHAIN_SIM_DIR) -o sim

# Runs one case of a chain test: $(call chain_run,<test>,<case>)
chain_run = $(CHAIN_CASES) $(2) --out build/$(1)/$(2) && $(CHAIN_SIM) $(VL_RUN_ARGS) +case=build/$(1)/$(2)
