# Antenna B 20 and 36 dB noisier, a full-scale tone on B, and B's enable
# changed in a frame and just before a burst
TESTS += e2e_diversity_noisy
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_diversity_noisy

test-e2e_diversity_noisy: e2e-sim
	$(call e2e_run,e2e_diversity_noisy,diversity_noisy)
