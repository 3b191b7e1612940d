# FIFO ordering properties (the formal harness) under random traffic
TESTS += fifo_props

test-fifo_props:
	@mkdir -p $(BUILD)/fifo_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_fifo_formal \
	  rtl/common/lrx_fifo.sv formal/lrx_fifo_formal.sv formal/tb_lrx_fifo_formal.sv \
	  --Mdir $(BUILD)/fifo_props -o sim
	$(BUILD)/fifo_props/sim $(VL_RUN_ARGS)
