# A frame cut off in its payload, and the next burst while it is still open
TESTS += backend_abort

test-backend_abort: backend-sim
	$(BACKEND_CASES) abort --out build/backend_abort
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_abort
