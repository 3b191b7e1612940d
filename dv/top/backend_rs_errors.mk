# Three and four byte errors in the shortened final codeword
TESTS += backend_rs_errors

test-backend_rs_errors: backend-sim
	$(BACKEND_CASES) rs_errors --out build/backend_rs_errors
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_rs_errors
