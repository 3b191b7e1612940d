TESTS += regs

test-regs:
	@mkdir -p build/regs
	$(VERILATOR) $(VL_FLAGS) $(TOP_HARNESS_FLAGS) $(TOP_HARNESS_SOURCES) $(CURDIR)/dv/top/test_regs.cpp \
	  --Mdir build/regs -o sim
	build/regs/sim $(VL_RUN_ARGS)
