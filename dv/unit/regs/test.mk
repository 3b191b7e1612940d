TESTS += regs_unit

REGS_UNIT_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_regs_pkg.sv rtl/top/lrx_regs.sv

test-regs_unit:
	@mkdir -p build/regs_unit
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_regs $(REGS_UNIT_SOURCES) \
	  dv/unit/regs/tb_lrx_regs.sv --Mdir build/regs_unit -o sim
	build/regs_unit/sim $(VL_RUN_ARGS)
