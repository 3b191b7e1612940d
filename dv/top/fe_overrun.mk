# ADC spacing violations: dropped words and o_input_overrun

TESTS += fe_overrun

test-fe_overrun:
	$(call fe_test,overrun)
