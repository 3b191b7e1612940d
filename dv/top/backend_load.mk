# Sixteen channels of back-to-back bursts against a stalling AXI slave. The CI
# run uses 250-byte frames, backend_load_full the 2,000-byte ones.
#
# The same loads on two equal branches, both antennas on every channel:
#   test-backend_load_diversity       250-byte frames, in make test
#   test-backend_load_full_diversity  2,000-byte frames (outside CI)
TESTS += backend_load backend_load_diversity
# Measured without coverage instrumentation and without a coverage instance (see dv/top/backend_common.mk)
UNINSTRUMENTED_TESTS += backend_load backend_load_diversity

test-backend_load test-backend_load_full test-backend_load_diversity test-backend_load_full_diversity: \
  test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$*
