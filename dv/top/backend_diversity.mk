# Two antennas on seven channels: equal branches, B 20 dB noisier, noise alone
# on B, a dead B, B 36 dB noisier (beyond the weight cap), B disabled, and two
# back-to-back frames at high Es/N0
TESTS += backend_diversity

test-backend_diversity: backend-sim
	$(BACKEND_CASES) diversity --out build/backend_diversity
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_diversity
