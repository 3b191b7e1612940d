# A sync word three symbols ahead of the true one, whose header fails its CRC
TESTS += backend_false_sync
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += backend_false_sync

test-backend_false_sync: backend-sim
	$(BACKEND_CASES) false_sync --out build/backend_false_sync
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_false_sync
