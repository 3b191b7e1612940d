# Resets of one cycle on all sixteen channels with both antennas, early in the
# run and in mid-traffic, each followed by programming and new frames
TESTS += e2e_reset_pulse
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_reset_pulse

test-e2e_reset_pulse: e2e-sim
	$(call e2e_run,e2e_reset_pulse,reset_pulse)
