TESTS += cordic

test-cordic:
	@mkdir -p build/cordic
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_cordic -F rtl/common.f \
	  dv/unit/cordic/tb_lrx_cordic.sv --Mdir build/cordic -o sim
	build/cordic/sim $(VL_RUN_ARGS)
