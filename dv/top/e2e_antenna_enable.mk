# ANT_ENABLE writes swept around the burst starts of twelve channels. The test
# has its own bench, whose model gives the burst detector each write at the
# detector's own timing, linked against the shared lrx_top model of the e2e tests.
TESTS += e2e_antenna_enable
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += e2e_antenna_enable

test-e2e_antenna_enable: e2e-sim
	@mkdir -p build/e2e_antenna_enable
	$(call e2e_link,build/e2e_antenna_enable/sim,$(E2E_MODEL_CLASSES) case_file test_antenna_enable)
	$(PYTHON) dv/top/make_antenna_sweep.py --check dv/tests/cases/e2e_antenna_enable.txt \
	  --adc build/e2e_antenna_enable/e2e_antenna_enable.adc --adc-b build/e2e_antenna_enable/e2e_antenna_enable.adc_b
	build/e2e_antenna_enable/sim $(VL_RUN_ARGS) +case+dv/tests/cases/e2e_antenna_enable.txt \
	  +adc+build/e2e_antenna_enable/e2e_antenna_enable.adc +adc_b+build/e2e_antenna_enable/e2e_antenna_enable.adc_b
