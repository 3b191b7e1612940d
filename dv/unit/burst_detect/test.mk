TESTS += burst_detect

BURST_DETECT_SOURCES := rtl/pkg/lrx_pkg.sv rtl/backend/lrx_burst_detect.sv
BURST_DETECT_MODEL := $(CURDIR)/dv/model/lrx_burst_detect.cpp
BURST_DETECT_SCENARIOS := ramp bridge bridge_edge release noise reset diversity antenna_enable enable_at_start \
  noise_both silent_warmup weights_cap weights_no_floor
# Noise and burst runs, one per line of arguments (commas stand for spaces).
# The weak runs give the signal level per sample, and the noise follows from Es/N0.
BURST_DETECT_RUNS := \
  false_start,+level=3 \
  false_start,+level=15 \
  false_start,+level=100 \
  false_start,+level=100,+squelch_offset=0x800 \
  false_start,+level=3,+ramp=0x400 \
  false_start,+level=15,+ramp=0x400 \
  false_start,+level=100,+squelch_offset=0x800,+ramp=0x400 \
  detect,+level=15 \
  detect,+level=15,+seed=2 \
  detect,+level=15,+ramp=0x600 \
  weak,+level=60,+es_n0=17 \
  weak,+level=60,+es_n0=20 \
  weak,+level=60,+es_n0=25

test-burst_detect:
	@mkdir -p build/burst_detect
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_burst_detect \
	  $(BURST_DETECT_SOURCES) dv/unit/burst_detect/tb_burst_detect.cpp $(BURST_DETECT_MODEL) \
	  --Mdir build/burst_detect -o sim
	@status=0; \
	for scenario in $(BURST_DETECT_SCENARIOS); do \
	  for seed in 1 2; do \
	    echo "burst_detect: $$scenario seed $$seed"; \
	    build/burst_detect/sim $(VL_RUN_ARGS) +scenario=$$scenario +seed=$$seed || status=1; \
	  done; \
	done; \
	for run in $(BURST_DETECT_RUNS); do \
	  args=$$(echo $$run | tr ',' ' '); \
	  echo "burst_detect: +scenario=$$args"; \
	  build/burst_detect/sim $(VL_RUN_ARGS) +scenario=$$args || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL: burst_detect scenarios failed"; exit 1; fi; \
	echo "PASS"
