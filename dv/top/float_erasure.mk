# Float study of erasure decoding: codeword failure and wrong-data rates over Es/N0 and the acceptance of random
# words. It takes about an hour on two cores of the shared machine, so it is a plain target and not a test.
ERASURE_STUDY_JOBS ?= 2

.PHONY: float-erasure-study float-erasure-study-quick float-erasure-accept
float-erasure-study:
	@mkdir -p $(BUILD)/float_erasure
	$(PYTHON) dv/pymodel/erasure_study.py --jobs $(ERASURE_STUDY_JOBS) --output $(BUILD)/float_erasure/results.rst \
		| tee $(BUILD)/float_erasure/study.log

float-erasure-study-quick:
	@mkdir -p $(BUILD)/float_erasure
	$(PYTHON) dv/pymodel/erasure_study.py --quick --jobs $(ERASURE_STUDY_JOBS) \
		--output $(BUILD)/float_erasure/quick.rst | tee $(BUILD)/float_erasure/quick.log

# The exact rates and the random-word counts alone, a few minutes
float-erasure-accept:
	@mkdir -p $(BUILD)/float_erasure
	$(PYTHON) dv/pymodel/erasure_study.py --accept-only --jobs $(ERASURE_STUDY_JOBS) \
		--output $(BUILD)/float_erasure/accept.rst | tee $(BUILD)/float_erasure/accept.log
