# Two frames four symbols apart on one channel, with and without a release between them
TESTS += chain_back_to_back

test-chain_back_to_back: chain-sim
	$(call chain_run,chain_back_to_back,back_to_back)
