TESTS += chan_filter_ram

CHAN_FILTER_RAM_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv \
  -F rtl/sim_macros.f rtl/frontend/lrx_tuner.sv rtl/frontend/lrx_cic.sv \
  rtl/frontend/lrx_chan_filter.sv rtl/frontend/lrx_frontend.sv

test-chan_filter_ram:
	@mkdir -p build/chan_filter_ram
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_chan_filter_ram $(CHAN_FILTER_RAM_SOURCES) \
	  dv/unit/chan_filter_ram/tb_chan_filter_ram.sv --Mdir build/chan_filter_ram -o sim
	build/chan_filter_ram/sim $(VL_RUN_ARGS) +mask=ffff
	build/chan_filter_ram/sim $(VL_RUN_ARGS) +mask=8189
	build/chan_filter_ram/sim $(VL_RUN_ARGS) +mask=ffff +antenna_b=c3a5
