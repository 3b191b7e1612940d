# All sixteen channels tuned at once, exact against the bit-true model and accurate against the float model

TESTS += fe_channels

test-fe_channels:
	$(call fe_test,channels)
