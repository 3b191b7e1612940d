TESTS += fifo

test-fifo:
	@mkdir -p build/fifo
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_fifo -F rtl/common.f \
	  dv/unit/fifo/tb_fifo_agent.sv dv/unit/fifo/tb_lrx_fifo.sv --Mdir build/fifo -o sim
	build/fifo/sim $(VL_RUN_ARGS)
