# Power steps inside the matched filter's span, so the exponent changes mid-span

TESTS += fe_power_step

test-fe_power_step:
	$(call fe_test,power_step)
