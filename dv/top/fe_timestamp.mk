# Delay through the front end and the matched filter for bursts at 16 consecutive periods

TESTS += fe_timestamp

test-fe_timestamp:
	$(call fe_test,timestamp)
