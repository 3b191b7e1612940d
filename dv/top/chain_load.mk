# Full input rate on sixteen channels with every replay running at once, with stalls
TESTS += chain_load

test-chain_load: chain-sim
	$(call chain_run,chain_load,load)
