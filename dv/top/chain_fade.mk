# Fades shorter and longer than the bridge time while a frame is open
TESTS += chain_fade

test-chain_fade: chain-sim
	$(call chain_run,chain_fade,fade)
