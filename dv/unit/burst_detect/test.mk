TESTS += burst_detect

BURST_DETECT_SOURCES := rtl/pkg/lrx_pkg.sv rtl/backend/lrx_burst_detect.sv
BURST_DETECT_MODEL := $(CURDIR)/dv/model/lrx_burst_detect.cpp
BURST_DETECT_SCENARIOS := ramp bridge bridge_edge release noise reset diversity antenna_enable enable_at_start \
  noise_both silent_warmup weights_cap weights_no_floor lock_race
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

# In make test COVERAGE=1 the whole test runs in the plain build, and
# cover-burst_detect runs five scenarios once (seed 1) in the coverage build.
# These five hit every line, branch and cover point of the unit that all 14
# scenarios hit, and each of the others hits none of its own. lock_race is
# the only one that reaches cover_rise_at_open and cover_wait_for_header.
UNINSTRUMENTED_TESTS += burst_detect
COVER_INSTANCES += burst_detect
BURST_DETECT_COVER_SCENARIOS := antenna_enable bridge diversity weights_cap lock_race

# $(call burst_detect_build,<folder>)
define burst_detect_build
	@mkdir -p $(1)
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_burst_detect \
	  $(BURST_DETECT_SOURCES) dv/unit/burst_detect/tb_burst_detect.cpp $(BURST_DETECT_MODEL) \
	  --Mdir $(1) -o sim
endef

# Each run writes its own coverage file (<test>_<run>.dat), because the runs
# would otherwise overwrite one another's
burst_detect_args = $(patsubst +verilator+coverage+file+%.dat,+verilator+coverage+file+%_$$name.dat,$(VL_RUN_ARGS))

# $(call burst_detect_scenarios,<folder>,<scenarios>,<seeds>)
define burst_detect_scenarios
	for scenario in $(2); do \
	  for seed in $(3); do \
	    echo "burst_detect: $$scenario seed $$seed"; \
	    name=$${scenario}_seed$$seed; \
	    $(1)/sim $(burst_detect_args) +scenario=$$scenario +seed=$$seed || status=1; \
	  done; \
	done
endef

test-burst_detect:
	$(call burst_detect_build,build/burst_detect)
	@status=0; \
	$(call burst_detect_scenarios,build/burst_detect,$(BURST_DETECT_SCENARIOS),1 2); \
	index=0; \
	for run in $(BURST_DETECT_RUNS); do \
	  args=$$(echo $$run | tr ',' ' '); \
	  index=$$((index + 1)); name=run$$index; \
	  echo "burst_detect: +scenario=$$args"; \
	  build/burst_detect/sim $(burst_detect_args) +scenario=$$args || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL: burst_detect scenarios failed"; exit 1; fi; \
	echo "PASS"

cover-burst_detect:
	$(call burst_detect_build,build/burst_detect_cover)
	@status=0; \
	$(call burst_detect_scenarios,build/burst_detect_cover,$(BURST_DETECT_COVER_SCENARIOS),1); \
	if [ $$status -ne 0 ]; then echo "FAIL: burst_detect scenarios failed"; exit 1; fi; \
	echo "PASS"
