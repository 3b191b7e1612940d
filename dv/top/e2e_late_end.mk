# A frame whose payload gives way after its header to random symbols on a
# slower symbol clock, so that the timing unit ends it several samples after
# the sent frame's end and the accounting bound counts from the later end
TESTS += e2e_late_end
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_late_end

test-e2e_late_end: e2e-sim
	$(call e2e_run,e2e_late_end,late_end)
