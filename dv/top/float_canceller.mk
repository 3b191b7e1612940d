# Float study of the adjacent-channel interference canceller: the victim's symbol error rate
# against the source level with and without cancellation, L1 and the check at it, the steps,
# the convergence time and the rise detector (doc/verification.rst, Canceller float study).
# The whole study takes about half an hour on two cores, so it is a plain target and not a test.
# canceller_smoke runs two bursts at one level in a few seconds and is a test.
# float-canceller-diversity finds L1 with two antennas and measures the float model's victim SER with
# cancellation there, the reference of test-backend_cancel_accuracy_diversity, in about ten minutes.
CANCELLER_STUDY_JOBS ?= 2

TESTS += canceller_smoke
# No simulation model, nothing to instrument
UNINSTRUMENTED_TESTS += canceller_smoke

.PHONY: float-canceller-study float-canceller-diversity test-canceller_smoke
float-canceller-study:
	@mkdir -p $(BUILD)/float_canceller
	$(PYTHON) dv/pymodel/canceller_study.py --jobs $(CANCELLER_STUDY_JOBS) \
		--output $(BUILD)/float_canceller/results.json | tee $(BUILD)/float_canceller/study.log

float-canceller-diversity:
	@mkdir -p $(BUILD)/float_canceller
	$(PYTHON) dv/pymodel/canceller_study.py --jobs $(CANCELLER_STUDY_JOBS) --parts l1_two check_two \
		--output $(BUILD)/float_canceller/diversity.json | tee $(BUILD)/float_canceller/diversity.log

test-canceller_smoke:
	@mkdir -p $(BUILD)/float_canceller
	$(PYTHON) dv/pymodel/canceller_study.py --smoke --jobs 1 --output $(BUILD)/float_canceller/smoke.json
