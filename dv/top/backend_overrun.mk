# A long frame behind a held AXI slave, closed as an overrun
TESTS += backend_overrun

test-backend_overrun: backend-sim
	$(BACKEND_CASES) overrun --out build/backend_overrun
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_overrun
