# Frames at +-600 and +-650 Hz on eight channels
TESTS += chain_offset

test-chain_offset: chain-sim
	$(call chain_run,chain_offset,offset)
