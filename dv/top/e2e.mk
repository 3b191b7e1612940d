# End-to-end tests of lrx_top from the case files of dv/top/make_cases.py. The
# cases share one simulation model, built once under a lock.
TESTS += e2e

# Every case runs for a million cycles or more, so the model's per-cycle code is
# compiled at -O2 in both builds (a later OPT_FAST overrides the one in VL_FLAGS)
#
# The plain model keeps the loops over the sixteen channels rolled, as the
# coverage build does. Unrolled, its code no longer fits a core's second-level
# cache with the canceller, and it ran e2e_cancel about a third slower. Both
# builds read dv/sim_settings.vlt.
E2E_VL_FLAGS := $(VL_FLAGS) -MAKEFLAGS OPT_FAST=-O2 $(if $(findstring --coverage,$(VL_FLAGS)),,--unroll-count 8)

# One model per set of simulator flags, so a coverage build never reuses a plain one
E2E_SIM_DIR := build/e2e_sim/$(shell echo '$(E2E_VL_FLAGS)' | md5sum | cut -c1-8)
E2E_SIM := $(E2E_SIM_DIR)/sim
E2E_DEPS := $(wildcard dv/top/*.cpp dv/top/*.h dv/model/*.cpp dv/model/*.h sw/*.h) rtl/lrx_top.f \
  rtl/sim_macros.f dv/sim_settings.vlt $(wildcard rtl/*/*.sv)

.PHONY: e2e-sim

e2e-sim:
	@mkdir -p $(E2E_SIM_DIR)
	@flock $(E2E_SIM_DIR)/.lock $(MAKE) --no-print-directory $(E2E_SIM)

$(E2E_SIM): $(E2E_DEPS)
	$(VERILATOR) $(E2E_VL_FLAGS) dv/sim_settings.vlt $(TOP_HARNESS_FLAGS) -CFLAGS -I$(CURDIR)/dv/model $(TOP_HARNESS_SOURCES) \
	  $(filter-out %_main.cpp,$(wildcard $(CURDIR)/dv/model/*.cpp)) $(CURDIR)/dv/top/case_file.cpp \
	  $(CURDIR)/dv/top/test_e2e.cpp --Mdir $(E2E_SIM_DIR) -o sim

# $(call e2e_link,<executable>,<test bench objects>[,<more source folders>]) links
# another test bench against the shared model, under its lock. regs,
# fe_timestamp_records and e2e_antenna_enable run lrx_top with the same flags, so
# they take the model from here instead of building it three more times.
E2E_HARNESS_CLASSES := bench adc_source apb_driver axi_memory host
E2E_MODEL_CLASSES := $(basename $(notdir $(filter-out %_main.cpp,$(wildcard dv/model/*.cpp))))
e2e_link = flock $(E2E_SIM_DIR)/.lock $(MAKE) --no-print-directory -C $(E2E_SIM_DIR) -f Vlrx_top.mk \
  -f $(CURDIR)/scripts/vl_link.mk link $(VL_MAKE_OPT) LINK_OUT=$(CURDIR)/$(1) LINK_CLASSES="$(E2E_HARNESS_CLASSES) $(2)" \
  LINK_DIRS="$(3)" > $(dir $(1))link.log 2>&1 || { cat $(dir $(1))link.log; exit 1; }

# Runs one case: $(call e2e_run,<test>,<case>). The ADC words of both
# antennas are rebuilt and checked against the committed description first.
# A case without antenna B words leaves an empty file for them.
e2e_run = mkdir -p build/$(1) && \
  $(PYTHON) dv/top/make_cases.py --case $(2) --check dv/tests/cases/e2e_$(2).txt --adc build/$(1)/e2e_$(2).adc \
    --adc-b build/$(1)/e2e_$(2).adc_b && \
  $(E2E_SIM) $(VL_RUN_ARGS) +case+dv/tests/cases/e2e_$(2).txt +adc+build/$(1)/e2e_$(2).adc \
    +adc_b+build/$(1)/e2e_$(2).adc_b

# All sixteen channels before a reset in mid-traffic: the reset and the error
# responses on a payload and a header on four, the frame accounting's error
# paths on four more and two short bursts on each of the other eight. The
# run holds every check of the former e2e_channels and e2e_faults, whose
# targets run it too.
E2E_CASE ?= basic

test-e2e: e2e-sim
	$(call e2e_run,e2e,$(E2E_CASE))

.PHONY: test-e2e_channels test-e2e_faults
test-e2e_channels test-e2e_faults: test-e2e
