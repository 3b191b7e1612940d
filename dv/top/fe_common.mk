# Shared build and run steps of the front-end tests (fe_*): stimulus from the
# frame generator, the front end and matched filter against the bit-true model,
# then the checks against the floating-point model

FE_SOURCES := -F rtl/lrx_frontend.f rtl/backend/lrx_matched_filter.sv -F rtl/sim_macros.f \
  dv/fe/tb_lrx_fe_chain.sv
FE_CPP := $(addprefix $(CURDIR)/dv/fe/,fe_sim.cpp fe_bench.cpp) \
  $(addprefix $(CURDIR)/dv/model/,lrx_frontend.cpp lrx_matched_filter.cpp lrx_common.cpp)

# $(call fe_test,<name>) builds into build/fe_<name> every time, so that
# changed flags (coverage) are picked up
define fe_test
	@mkdir -p build/fe_$(1)
	$(PYTHON) dv/fe/fe_cases.py gen --test $(1) --out build/fe_$(1)
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module tb_lrx_fe_chain $(FE_SOURCES) $(FE_CPP) \
	  -CFLAGS -I$(CURDIR)/dv/fe -CFLAGS -I$(CURDIR)/dv/model --Mdir build/fe_$(1) -o sim > build/fe_$(1)/build.log
	build/fe_$(1)/sim $(VL_RUN_ARGS) +case+build/fe_$(1)/case.txt
	$(PYTHON) dv/fe/fe_cases.py check --test $(1) --dir build/fe_$(1)
endef
