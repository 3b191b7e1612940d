# Two antennas on five channels: equal branches, B noisier, a dead B, B beyond
# the weight cap, and B enabled and disabled around and inside open frames
TESTS += chain_diversity

test-chain_diversity: chain-sim
	$(call chain_run,chain_diversity,diversity)
