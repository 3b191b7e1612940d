# Decision latency with the last symbol of a frame at every sixteenth of a symbol,
# one channel enabled and all sixteen enabled
TESTS += chain_latency

test-chain_latency: chain-sim
	@status=0; \
	for run in latency_one latency_all; do \
	  $(call chain_run,chain_latency,$$run) || status=1; \
	done; \
	exit $$status
