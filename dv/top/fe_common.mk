# Shared build and run steps of the front-end tests (fe_*): stimulus from the
# frame generator, the front end and matched filter against the bit-true model,
# then the checks against the floating-point model

FE_SOURCES := -F rtl/lrx_frontend.f rtl/backend/lrx_matched_filter.sv -F rtl/sim_macros.f \
  dv/fe/tb_lrx_fe_chain.sv
FE_CPP := $(addprefix $(CURDIR)/dv/fe/,fe_sim.cpp fe_bench.cpp) \
  $(addprefix $(CURDIR)/dv/model/,lrx_frontend.cpp lrx_matched_filter.cpp lrx_common.cpp)

# The fe_* tests share one simulation model, built once under a lock. There is
# one model per set of simulator flags, so a coverage build never reuses a
# plain one. The model depends on every RTL, bench and model source, so that a
# changed file rebuilds it.
FE_SIM_DIR := build/fe_sim/$(shell echo '$(VL_FLAGS)' | md5sum | cut -c1-8)
FE_SIM := $(FE_SIM_DIR)/sim
FE_DEPS := $(wildcard rtl/*.f rtl/*/*.sv dv/fe/*.sv dv/fe/*.cpp dv/fe/*.h dv/model/*.cpp dv/model/*.h)

.PHONY: fe-sim

fe-sim:
	@mkdir -p $(FE_SIM_DIR)
	@flock $(FE_SIM_DIR)/.lock $(MAKE) --no-print-directory $(FE_SIM)

$(FE_SIM): $(FE_DEPS)
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module tb_lrx_fe_chain $(FE_SOURCES) $(FE_CPP) \
	  -CFLAGS -I$(CURDIR)/dv/fe -CFLAGS -I$(CURDIR)/dv/model --Mdir $(FE_SIM_DIR) -o sim > $(FE_SIM_DIR)/build.log 2>&1 \
	  || { cat $(FE_SIM_DIR)/build.log; exit 1; }

# $(call fe_test,<name>) runs one fe test on the shared model, in build/fe_<name>
define fe_test
	@mkdir -p build/fe_$(1)
	@$(MAKE) --no-print-directory fe-sim
	$(PYTHON) dv/fe/fe_cases.py gen --test $(1) --out build/fe_$(1)
	$(FE_SIM) $(VL_RUN_ARGS) +case+build/fe_$(1)/case.txt
	$(PYTHON) dv/fe/fe_cases.py check --test $(1) --dir build/fe_$(1)
endef
