# All sixteen channels on their own raster centres, two short bursts each
TESTS += e2e_channels

test-e2e_channels: e2e-sim
	$(call e2e_run,e2e_channels,channels)
