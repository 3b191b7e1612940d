# Float study of two-antenna diversity: SER curves and the SER point with two equal
# branches. It takes minutes on every core, so it is a plain target and not a test.
.PHONY: float-diversity-study
float-diversity-study:
	@mkdir -p $(BUILD)/float_diversity
	$(PYTHON) dv/pymodel/diversity_study.py --jobs $(NPROC) | tee $(BUILD)/float_diversity/study.log
