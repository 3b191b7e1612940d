# Clean frames at random timing on eight channels, offsets of 0 and +-500 Hz, with stalls
TESTS += chain_clean

test-chain_clean: chain-sim
	$(call chain_run,chain_clean,clean)
