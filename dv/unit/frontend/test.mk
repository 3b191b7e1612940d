# Front-end unit test against the C++ reference model: six scenarios of the
# whole front end (the last three with antenna B enabled), then the channel
# filter alone over its full input range

FRONTEND_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv \
  -F rtl/sim_macros.f rtl/frontend/lrx_tuner.sv rtl/frontend/lrx_cic.sv \
  rtl/frontend/lrx_chan_filter.sv rtl/frontend/lrx_frontend.sv

TESTS += frontend

# The build runs every time, so that changed flags (coverage) are picked up
test-frontend:
	@mkdir -p build/frontend
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_frontend $(FRONTEND_SOURCES) \
	  dv/unit/frontend/tb_frontend.cpp -CFLAGS -I$(CURDIR)/dv/unit/frontend \
	  --Mdir build/frontend -o sim
	build/frontend/sim $(VL_RUN_ARGS) +scenario=traffic
	build/frontend/sim $(VL_RUN_ARGS) +scenario=reset
	build/frontend/sim $(VL_RUN_ARGS) +scenario=slots
	build/frontend/sim $(VL_RUN_ARGS) +scenario=antennas
	build/frontend/sim $(VL_RUN_ARGS) +scenario=strong_b
	build/frontend/sim $(VL_RUN_ARGS) +scenario=late_drain
	@mkdir -p build/frontend/chan_filter
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_chan_filter $(FRONTEND_SOURCES) \
	  dv/unit/frontend/tb_chan_filter.cpp -CFLAGS -I$(CURDIR)/dv/unit/frontend \
	  --Mdir build/frontend/chan_filter -o sim
	build/frontend/chan_filter/sim $(VL_RUN_ARGS)
