# A different burst on each antenna of every channel with only one antenna
# enabled, so that nothing crosses antennas or channels
TESTS += e2e_diversity_isolation
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_diversity_isolation

test-e2e_diversity_isolation: e2e-sim
	$(call e2e_run,e2e_diversity_isolation,diversity_isolation)
