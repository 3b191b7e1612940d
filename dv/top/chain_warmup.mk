# Frames right after the burst detector's warm-up under the default settings
TESTS += chain_warmup

test-chain_warmup: chain-sim
	$(call chain_run,chain_warmup,warmup)
