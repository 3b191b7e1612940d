TESTS += timing
# The testbench writes no coverage data, so make test COVERAGE=1 runs it in the plain build
UNINSTRUMENTED_TESTS += timing

TIMING_SOURCES := rtl/pkg/lrx_pkg.sv rtl/common/lrx_ram_sp.sv rtl/common/lrx_fifo.sv \
  rtl/common/lrx_cordic.sv rtl/macros/fakeram7_2048x39.sv rtl/backend/lrx_farrow.sv \
  rtl/backend/lrx_timing_estimator.sv rtl/backend/lrx_timing_power.sv \
  rtl/backend/lrx_timing.sv
TIMING_MODEL := $(CURDIR)/dv/model/lrx_timing.cpp $(CURDIR)/dv/model/lrx_burst_detect.cpp \
  $(CURDIR)/dv/model/lrx_common.cpp
TIMING_SCENARIOS := multi all16 single reset grid drift crossing diversity diversity16

test-timing:
	@mkdir -p build/timing
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_timing \
	  $(TIMING_SOURCES) dv/unit/timing/tb_timing.cpp $(TIMING_MODEL) \
	  -CFLAGS "-I$(CURDIR)/dv/model" --Mdir build/timing -o sim
	@status=0; \
	for scenario in $(TIMING_SCENARIOS); do \
	  for seed in 1 2; do \
	    echo "timing: $$scenario seed $$seed"; \
	    build/timing/sim $(VL_RUN_ARGS) +scenario=$$scenario +seed=$$seed || status=1; \
	  done; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL: timing scenarios failed"; exit 1; fi; \
	echo "PASS"
