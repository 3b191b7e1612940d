# The weight rule at the cap's edge and one unit either side of it with either
# antenna the noisier, one floor or none above the floor minimum, and equal floors
TESTS += e2e_diversity_weights
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_diversity_weights

test-e2e_diversity_weights: e2e-sim
	$(call e2e_run,e2e_diversity_weights,diversity_weights)
