# Sixteen channels of back-to-back bursts against a stalling AXI slave with the
# interference canceller on eight pairs at L1, outside make test.
# test-backend_cancel_load sends 250-byte frames, test-backend_cancel_load_full
# 2,000-byte ones. Their _diversity twins run on both antennas of every channel,
# the sources at the two-antenna L1.
.PHONY: test-backend_cancel_load test-backend_cancel_load_full \
        test-backend_cancel_load_diversity test-backend_cancel_load_full_diversity

test-backend_cancel_load test-backend_cancel_load_full \
test-backend_cancel_load_diversity test-backend_cancel_load_full_diversity: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$*
