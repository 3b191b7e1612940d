# Sixteen channels of back-to-back bursts against a stalling AXI slave. The CI
# run uses 250-byte frames, backend_load_full the 2,000-byte ones.
TESTS += backend_load
# Measured without coverage instrumentation (see dv/top/backend_common.mk)
UNINSTRUMENTED_TESTS += backend_load

test-backend_load test-backend_load_full: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$*
