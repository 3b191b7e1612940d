TESTS += ram

test-ram:
	@mkdir -p build/ram
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_ram -F rtl/common.f -F rtl/sim_macros.f \
	  dv/unit/ram/tb_ram_sp_agent.sv dv/unit/ram/tb_ram_1r1w_agent.sv dv/unit/ram/tb_lrx_ram.sv \
	  --Mdir build/ram -o sim
	build/ram/sim $(VL_RUN_ARGS)
