# Rings of one and two slots that the host frees late
TESTS += backend_ring_full

test-backend_ring_full: backend-sim
	$(BACKEND_CASES) ring_full --out build/backend_ring_full
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_ring_full
