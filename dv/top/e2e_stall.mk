# Write responses withheld until a channel's third frame stalls the record tokens
TESTS += e2e_stall

test-e2e_stall: e2e-sim
	$(call e2e_run,e2e_stall,stall)
