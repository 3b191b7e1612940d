# The interference canceller on both sides of one source, with both antennas
# on one pair and a reset while the source sends
TESTS += e2e_cancel
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_cancel

test-e2e_cancel: e2e-sim
	$(call e2e_run,e2e_cancel,cancel)

# The same at the reset value of CANCEL_STEP after its convergence time, a
# reset on noise alone and a CANCEL_CTRL write while the channel is enabled.
# It takes about half an hour, so it is not part of make test.
.PHONY: test-e2e_cancel_long
test-e2e_cancel_long: e2e-sim
	$(call e2e_run,e2e_cancel_long,cancel_long)
