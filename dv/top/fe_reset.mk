# Start from random state, resets in mid-traffic and a word in the first cycle after reset

TESTS += fe_reset

test-fe_reset:
	$(call fe_test,reset)
