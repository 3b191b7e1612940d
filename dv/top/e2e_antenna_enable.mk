# ANT_ENABLE writes swept around the burst starts of twelve channels. The test
# has its own bench, whose model gives the burst detector each write at the
# detector's own timing, so it builds its own simulation model.
TESTS += e2e_antenna_enable

test-e2e_antenna_enable:
	@mkdir -p build/e2e_antenna_enable
	$(VERILATOR) $(VL_FLAGS) $(TOP_HARNESS_FLAGS) -CFLAGS -I$(CURDIR)/dv/model $(TOP_HARNESS_SOURCES) \
	  $(filter-out %_main.cpp,$(wildcard $(CURDIR)/dv/model/*.cpp)) $(CURDIR)/dv/top/case_file.cpp \
	  $(CURDIR)/dv/top/test_antenna_enable.cpp --Mdir build/e2e_antenna_enable -o sim
	$(PYTHON) dv/top/make_antenna_sweep.py --check dv/tests/cases/e2e_antenna_enable.txt \
	  --adc build/e2e_antenna_enable/e2e_antenna_enable.adc --adc-b build/e2e_antenna_enable/e2e_antenna_enable.adc_b
	build/e2e_antenna_enable/sim $(VL_RUN_ARGS) +case+dv/tests/cases/e2e_antenna_enable.txt \
	  +adc+build/e2e_antenna_enable/e2e_antenna_enable.adc +adc_b+build/e2e_antenna_enable/e2e_antenna_enable.adc_b
