TESTS += regs

test-regs: e2e-sim
	@mkdir -p build/regs
	$(call e2e_link,build/regs/sim,test_regs)
	build/regs/sim $(VL_RUN_ARGS)
