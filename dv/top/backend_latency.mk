# Frame end to record latency of one channel alone with the periods around its
# frame ends at their real length, of one channel while the fifteen others
# complete codewords in the same symbol, and of sixteen channels ending
# together. backend_latency_full adds the one channel at the shortened period
# and measures more timing phases and rounds.
#
# The same runs on two equal branches, both antennas on every channel:
#   test-backend_latency_diversity         latency_realtime_diversity, latency_all16_diversity
#   test-backend_latency_loaded_diversity  latency_loaded_diversity
TESTS += backend_latency backend_latency_loaded backend_latency_diversity backend_latency_loaded_diversity
# Measured without coverage instrumentation, backend_latency_loaded with a coverage instance (see
# dv/top/backend_common.mk)
UNINSTRUMENTED_TESTS += backend_latency backend_latency_loaded backend_latency_diversity \
                        backend_latency_loaded_diversity
COVER_INSTANCES += backend_latency_loaded

BACKEND_LATENCY_RUNS := latency_realtime latency_all16
BACKEND_LATENCY_FULL_RUNS := latency_alone latency_realtime latency_loaded_full latency_all16_full
BACKEND_LATENCY_DIVERSITY_RUNS := latency_realtime_diversity latency_all16_diversity

define backend_latency_runs
	@status=0; \
	for run in $(2); do \
	  $(BACKEND_CASES) $$run --out build/$(1)/$$run && \
	  $(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/$(1)/$$run || status=1; \
	done; \
	exit $$status
endef

test-backend_latency: backend-sim
	$(call backend_latency_runs,backend_latency,$(BACKEND_LATENCY_RUNS))

test-backend_latency_diversity: backend-sim
	$(call backend_latency_runs,backend_latency_diversity,$(BACKEND_LATENCY_DIVERSITY_RUNS))

test-backend_latency_loaded test-backend_latency_loaded_diversity: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$*

test-backend_latency_full: backend-sim
	$(call backend_latency_runs,backend_latency_full,$(BACKEND_LATENCY_FULL_RUNS))

cover-backend_latency_loaded: backend-sim
	$(BACKEND_CASES) latency_loaded --out build/backend_latency_loaded_cover
	$(call backend_cover_run,build/backend_latency_loaded_cover)
