# Burst acquisition at Es/N0 = 15 dB and noise bursts that must not give good records
#
# test-backend_acquisition_diversity runs the same 512 bursts and 512 noise
# bursts on two equal branches, 15 dB per antenna. One target is not
# registered with make test:
#   test-backend_acquisition_4096       one antenna, 4,096 bursts and 4,096 noise bursts
#                                       in eight parts of 512 on their own seeds, checked on
#                                       the sum of the parts (outside CI)
# The parts run ACQUISITION_PARTS_JOBS at a time, and each part can also be run
# alone as test-backend_acquisition_4096_part<n>.
TESTS += backend_acquisition backend_acquisition_diversity
# Measured without coverage instrumentation, coverage from cover-backend_acquisition (see dv/top/backend_common.mk)
UNINSTRUMENTED_TESTS += backend_acquisition backend_acquisition_diversity
COVER_INSTANCES += backend_acquisition

test-backend_acquisition test-backend_acquisition_diversity: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$*

cover-backend_acquisition: backend-sim
	$(BACKEND_CASES) acquisition --out build/backend_acquisition_cover
	$(call backend_cover_run,build/backend_acquisition_cover)

ACQUISITION_4096 := build/backend_acquisition_4096
ACQUISITION_PARTS := 0 1 2 3 4 5 6 7
ACQUISITION_PARTS_JOBS ?= 8

# $(call acquisition_parts,<part target prefix>,<part folder prefix>,<parts>) runs
# the parts ACQUISITION_PARTS_JOBS at a time and checks their sum. A part that
# fails still leaves the others running, and the sum then fails on it.
define acquisition_parts
	+@status=0; \
	$(MAKE) --no-print-directory -k -j$(ACQUISITION_PARTS_JOBS) \
	  $(addprefix $(1),$(3)) || status=1; \
	$(PYTHON) dv/backend/combine_acquisition.py $(addprefix $(2),$(3)) || status=1; \
	exit $$status
endef

# $(call acquisition_part,<case command>,<scenario>,<folder>,<part>) runs one part
# and prints its counts. The folder is cleared first, so that the sum never reads
# the log of an earlier run.
define acquisition_part
	@rm -rf $(3)
	$(1) $(2) --part $(4) --out $(3)
	@if $(BACKEND_SIM) $(VL_RUN_ARGS) +case=$(3) +verdict=0 > $(3)/sim.log 2>&1; then \
	  grep -E "^erasure decoding|^acquisition at|^noise bursts|^source frames|^frame frequency|^harness checks passed" \
	    $(3)/sim.log | sed 's/^/part $(4): /'; \
	else \
	  tail -n 40 $(3)/sim.log | sed 's/^/part $(4): /'; exit 1; \
	fi
endef

test-backend_acquisition_4096: backend-sim
	$(call acquisition_parts,test-backend_acquisition_4096_part,$(ACQUISITION_4096)/part,$(ACQUISITION_PARTS))

test-backend_acquisition_4096_part%: backend-sim
	$(call acquisition_part,$(BACKEND_CASES),acquisition_4096,$(ACQUISITION_4096)/part$*,$*)
