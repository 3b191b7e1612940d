# A dead antenna A whose converter noise alone gives a valid floor against a
# live B far noisier, with the bursts on B alone, and a control channel with
# the bursts on both. In the bit-true model A's floor lies between 299 and 372
# at the burst starts (260 to 462 over the run) and B's near 4,900, so d is 18.
TESTS += backend_dead_antenna

test-backend_dead_antenna: backend-sim
	$(BACKEND_CASES) dead_antenna --out build/backend_dead_antenna
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_dead_antenna
