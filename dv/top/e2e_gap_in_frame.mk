# Frames whose ramp fires before their squelch opens, each with about twelve
# symbols left out of its payload, which must not start a burst
TESTS += e2e_gap_in_frame
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_gap_in_frame

test-e2e_gap_in_frame: e2e-sim
	$(call e2e_run,e2e_gap_in_frame,gap_in_frame)
