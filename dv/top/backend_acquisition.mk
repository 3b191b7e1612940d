# Burst acquisition at Es/N0 = 15 dB and noise bursts that must not give good records
TESTS += backend_acquisition
# Measured without coverage instrumentation, coverage from cover-backend_acquisition (see dv/top/backend_common.mk)
UNINSTRUMENTED_TESTS += backend_acquisition
COVER_INSTANCES += backend_acquisition

test-backend_acquisition: backend-sim
	$(BACKEND_CASES) acquisition --out build/backend_acquisition
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_acquisition

cover-backend_acquisition: backend-sim
	$(BACKEND_CASES) acquisition --out build/backend_acquisition_cover
	$(call backend_cover_run,build/backend_acquisition_cover)
