TESTS += e2e

E2E_CASE ?= basic
E2E_CASE_FILE := dv/tests/cases/e2e_$(E2E_CASE).txt
E2E_MODEL := $(filter-out %_main.cpp,$(wildcard $(CURDIR)/dv/model/*.cpp))

test-e2e:
	@mkdir -p build/e2e
	$(PYTHON) dv/top/make_cases.py --case $(E2E_CASE) --check $(E2E_CASE_FILE) --adc build/e2e/e2e_$(E2E_CASE).adc
	$(VERILATOR) $(VL_FLAGS) $(TOP_HARNESS_FLAGS) -CFLAGS -I$(CURDIR)/dv/model $(TOP_HARNESS_SOURCES) \
	  $(E2E_MODEL) $(CURDIR)/dv/top/case_file.cpp $(CURDIR)/dv/top/test_e2e.cpp --Mdir build/e2e -o sim
	build/e2e/sim $(VL_RUN_ARGS) +case+$(E2E_CASE_FILE) +adc+build/e2e/e2e_$(E2E_CASE).adc
