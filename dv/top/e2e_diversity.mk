# Both antennas on most channels: equal branches, a weak or silent branch,
# powers at a high Es/N0, enables that differ, and a reset while both receive
TESTS += e2e_diversity
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_diversity

test-e2e_diversity: e2e-sim
	$(call e2e_run,e2e_diversity,diversity)
