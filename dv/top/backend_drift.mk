# Two bursts whose symbol clocks run 1,500 ppm slow and fast, so the timing
# unit stuffs and slips samples in the payload
TESTS += backend_drift
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += backend_drift

test-backend_drift: backend-sim
	$(BACKEND_CASES) drift --out build/backend_drift
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_drift
