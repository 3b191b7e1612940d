# Frames found in a running search whose level rises across the ramp
# threshold around the sample that completes their header
TESTS += e2e_rise_at_lock

test-e2e_rise_at_lock: e2e-sim
	$(call e2e_run,e2e_rise_at_lock,rise_at_lock)
