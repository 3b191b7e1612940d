TESTS += timing_replay

TIMING_REPLAY_SOURCES := rtl/pkg/lrx_pkg.sv rtl/common/lrx_ram_sp.sv rtl/common/lrx_fifo.sv \
  rtl/common/lrx_cordic.sv rtl/macros/fakeram7_2048x39.sv rtl/backend/lrx_farrow.sv \
  rtl/backend/lrx_timing_estimator.sv rtl/backend/lrx_timing_power.sv \
  rtl/backend/lrx_timing.sv

test-timing_replay:
	@mkdir -p build/timing_replay
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_timing_replay $(TIMING_REPLAY_SOURCES) \
	  dv/unit/timing_replay/tb_timing_replay.sv --Mdir build/timing_replay -o sim
	build/timing_replay/sim $(VL_RUN_ARGS)
