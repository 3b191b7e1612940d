# Frame end to record latency with the interference canceller on eight pairs at L1,
# outside make test: one victim alone with its source (cancel_latency_alone), one
# victim's frames ending while the fifteen other channels complete codewords in the
# same symbol (cancel_latency_loaded), and all sixteen channels ending together
# (cancel_latency_all16). A victim's frame is measured from its last symbol leaving
# the matched filter, after the canceller's delay. test-backend_cancel_latency_diversity
# runs the three cases on both antennas of every channel, the sources at the
# two-antenna L1.
.PHONY: test-backend_cancel_latency test-backend_cancel_latency_diversity

CANCEL_LATENCY_RUNS := cancel_latency_alone cancel_latency_loaded cancel_latency_all16
CANCEL_LATENCY_DIVERSITY_RUNS := $(addsuffix _diversity,$(CANCEL_LATENCY_RUNS))

test-backend_cancel_latency: backend-sim
	$(call backend_latency_runs,backend_cancel_latency,$(CANCEL_LATENCY_RUNS))

test-backend_cancel_latency_diversity: backend-sim
	$(call backend_latency_runs,backend_cancel_latency_diversity,$(CANCEL_LATENCY_DIVERSITY_RUNS))
