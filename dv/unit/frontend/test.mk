# Front-end unit tests against the C++ reference model

FRONTEND_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv -F rtl/sim_macros.f \
  rtl/frontend/lrx_tuner.sv rtl/frontend/lrx_cic.sv rtl/frontend/lrx_chan_filter.sv \
  rtl/frontend/lrx_frontend.sv
FRONTEND_HARNESS := dv/unit/frontend/tb_frontend.cpp
FRONTEND_DEPS := dv/unit/frontend/frontend_model.h dv/unit/frontend/table_reader.h

TESTS += frontend frontend_reset

build/frontend/sim: $(FRONTEND_HARNESS) $(FRONTEND_DEPS) $(wildcard rtl/frontend/*.sv) rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv
	@mkdir -p build/frontend
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_frontend $(FRONTEND_SOURCES) \
	  $(FRONTEND_HARNESS) -CFLAGS -I$(CURDIR)/dv/unit/frontend --Mdir build/frontend -o sim

test-frontend: build/frontend/sim
	build/frontend/sim $(VL_RUN_ARGS) +scenario=traffic

test-frontend_reset: build/frontend/sim
	build/frontend/sim $(VL_RUN_ARGS) +scenario=reset
