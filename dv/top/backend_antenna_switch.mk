# Antenna enables changed in mid-frame and just before a burst
TESTS += backend_antenna_switch
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += backend_antenna_switch

test-backend_antenna_switch: backend-sim
	$(BACKEND_CASES) antenna_switch --out build/backend_antenna_switch
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_antenna_switch
