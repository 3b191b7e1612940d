# Timing unit weight properties (the formal harness) under random bursts and output stalls
TESTS += timing_weights_props

test-timing_weights_props:
	@mkdir -p $(BUILD)/timing_weights_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_timing_weights_formal \
	  rtl/pkg/lrx_pkg.sv rtl/common/lrx_ram_sp.sv rtl/common/lrx_fifo.sv rtl/common/lrx_cordic.sv \
	  rtl/backend/lrx_farrow.sv rtl/backend/lrx_timing_estimator.sv rtl/backend/lrx_timing_power.sv \
	  rtl/backend/lrx_timing.sv rtl/macros/fakeram7_2048x39.sv \
	  formal/lrx_timing_weights_formal.sv formal/tb_lrx_timing_weights_formal.sv \
	  --Mdir $(BUILD)/timing_weights_props -o sim
	$(BUILD)/timing_weights_props/sim $(VL_RUN_ARGS)
