# Channel disable and retune in a frame, a burst start in a frame and a full ring
TESTS += e2e_faults

test-e2e_faults: e2e-sim
	$(call e2e_run,e2e_faults,faults)
