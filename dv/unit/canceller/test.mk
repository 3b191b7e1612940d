TESTS += canceller

# The canceller's files in the order of the back-end file list
CANCELLER_RTL := $(addprefix $(RTL)/,$(shell grep 'lrx_canceller' $(RTL)/lrx_backend.f))
CANCELLER_SOURCES := $(RTL)/pkg/lrx_pkg.sv $(RTL)/pkg/lrx_tables_pkg.sv $(RTL)/common/lrx_ram_sp.sv \
  $(RTL)/common/lrx_ram_1r1w.sv -F $(RTL)/sim_macros.f $(CANCELLER_RTL)
# Bypass and isolation checks of the proof, bound into the unit
CANCELLER_CHECKS := formal/lrx_canceller_check.sv formal/lrx_canceller_bind.sv
CANCELLER_MODEL := $(addprefix $(CURDIR)/dv/model/,lrx_canceller.cpp lrx_common.cpp lrx_frontend.cpp \
  lrx_burst_detect.cpp)
CANCELLER_CASES := random slips replay silent headroom saturation shared own_source source_victim retune \
  antennas settings warmup reset off ring_age source_return
CANCELLER_SEEDS := 1 2

# In make test COVERAGE=1 every case runs in the plain build, and
# cover-canceller runs the four cases that hit every coverage point of the
# seventeen once more, on one seed, in the coverage build
UNINSTRUMENTED_TESTS += canceller
COVER_INSTANCES += canceller
CANCELLER_COVER_CASES := shared source_return random retune

# $(call canceller_build,<folder>)
define canceller_build
	@mkdir -p $(1)
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_canceller dv/sim_settings.vlt \
	  $(CANCELLER_SOURCES) $(CANCELLER_CHECKS) dv/unit/canceller/tb_canceller.cpp $(CANCELLER_MODEL) \
	  -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/dv/unit/canceller" --Mdir $(1) -o sim
endef

# Each run writes its own coverage file (<test>_<case>_seed<seed>.dat)
canceller_args = $(patsubst +verilator+coverage+file+%.dat,+verilator+coverage+file+%_$${case}_seed$$seed.dat,$(VL_RUN_ARGS))

# $(call canceller_cases,<folder>,<cases>,<seeds>)
define canceller_cases
	@status=0; \
	for case in $(2); do \
	  for seed in $(3); do \
	    echo "canceller: $$case seed $$seed"; \
	    $(1)/sim $(canceller_args) +case=$$case +seed=$$seed || status=1; \
	  done; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL: canceller cases failed"; exit 1; fi; \
	echo "PASS"
endef

.PHONY: test-canceller cover-canceller

test-canceller:
	$(call canceller_build,$(BUILD)/canceller_unit)
	$(call canceller_cases,$(BUILD)/canceller_unit,$(CANCELLER_CASES),$(CANCELLER_SEEDS))

cover-canceller:
	$(call canceller_build,$(BUILD)/canceller_unit_cover)
	$(call canceller_cases,$(BUILD)/canceller_unit_cover,$(CANCELLER_COVER_CASES),1)
