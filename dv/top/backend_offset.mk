# Frequency offsets of 600 and 650 Hz either way at 30 dB and 15 dB. The CI
# run sends 120-byte frames, backend_offset_full 2,000-byte ones.
TESTS += backend_offset
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += backend_offset

test-backend_offset test-backend_offset_full: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$*
