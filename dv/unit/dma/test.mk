TESTS += dma

test-dma:
	@mkdir -p build/dma
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module tb_lrx_dma \
	  -F dv/unit/dma/sources.f -F rtl/sim_macros.f dv/unit/dma/tb_dma.cpp \
	  --Mdir build/dma -o sim
	build/dma/sim $(VL_RUN_ARGS)
