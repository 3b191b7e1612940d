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

# A part that fails still leaves the others running, and the sum then fails on it
test-backend_acquisition_4096: backend-sim
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(ACQUISITION_PARTS_JOBS) \
	  $(addprefix test-backend_acquisition_4096_part,$(ACQUISITION_PARTS)) || status=1; \
	$(PYTHON) dv/backend/combine_acquisition.py $(addprefix $(ACQUISITION_4096)/part,$(ACQUISITION_PARTS)) || status=1; \
	exit $$status

# Clear the part's folder first, so that the sum never reads the log of an earlier run
test-backend_acquisition_4096_part%: backend-sim
	@rm -rf $(ACQUISITION_4096)/part$*
	$(BACKEND_CASES) acquisition_4096 --part $* --out $(ACQUISITION_4096)/part$*
	@if $(BACKEND_SIM) $(VL_RUN_ARGS) +case=$(ACQUISITION_4096)/part$* +verdict=0 \
	  > $(ACQUISITION_4096)/part$*/sim.log 2>&1; then \
	  grep -E "^acquisition at|^noise bursts|^frame frequency|^harness checks passed" $(ACQUISITION_4096)/part$*/sim.log \
	    | sed 's/^/part $*: /'; \
	else \
	  tail -n 40 $(ACQUISITION_4096)/part$*/sim.log | sed 's/^/part $*: /'; exit 1; \
	fi
