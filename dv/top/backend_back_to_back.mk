# A burst 4 symbols after another on the same channel, 20 dB weaker and half a
# symbol later
TESTS += backend_back_to_back
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += backend_back_to_back

test-backend_back_to_back: backend-sim
	$(BACKEND_CASES) back_to_back --out build/backend_back_to_back
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_back_to_back
