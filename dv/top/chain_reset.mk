# A reset in the middle of strong frames, then weak frames at another timing on the same channels
TESTS += chain_reset

test-chain_reset: chain-sim
	$(call chain_run,chain_reset,reset)
