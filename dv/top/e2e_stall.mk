# Three frames back to back on one channel with the write responses withheld,
# so that the third one stalls the record tokens
TESTS += e2e_stall

test-e2e_stall: e2e-sim
	$(call e2e_run,e2e_stall,stall)
