# Antenna B disabled under full-scale noise, then enabled on zero words: the
# records must be those of antenna A alone
TESTS += e2e_diversity_off
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_diversity_off

test-e2e_diversity_off: e2e-sim
	$(call e2e_run,e2e_diversity_off,diversity_off)
