# A different burst on each antenna of every channel with only one antenna
# enabled, so that nothing crosses antennas or channels
TESTS += e2e_diversity_isolation

test-e2e_diversity_isolation: e2e-sim
	$(call e2e_run,e2e_diversity_isolation,diversity_isolation)
