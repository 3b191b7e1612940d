# Rejection of a strong adjacent-channel signal at the matched-filter output

TESTS += fe_adjacent

test-fe_adjacent:
	$(call fe_test,adjacent)
