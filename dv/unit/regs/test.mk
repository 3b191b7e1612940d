TESTS += regs_unit

REGS_UNIT_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_regs_pkg.sv rtl/top/lrx_regs.sv

# The bench runs a few hundred cycles, so the model is compiled without
# optimization, which cut the processor time of its build to about a quarter.
REGS_UNIT_VL_FLAGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

test-regs_unit:
	@mkdir -p build/regs_unit
	$(VERILATOR) $(VL_FLAGS) $(REGS_UNIT_VL_FLAGS) --binary --top-module tb_lrx_regs $(REGS_UNIT_SOURCES) \
	  dv/unit/regs/tb_lrx_regs.sv --Mdir build/regs_unit -o sim
	build/regs_unit/sim $(VL_RUN_ARGS)
