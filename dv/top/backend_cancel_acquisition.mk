# Victim burst acquisition at Es/N0 = 15 dB with the interference canceller on eight
# pairs at L1, outside make test. Four parts of cancel_acquisition, each on its own
# seed with 16 victim bursts and 16 noise bursts per victim inside one source frame,
# checked on their sum by dv/backend/combine_acquisition.py like
# test-backend_acquisition_4096. A part can also run alone as
# test-backend_cancel_acquisition_part<n>. test-backend_cancel_acquisition_no_source
# runs the same victims without their sources as a reference.
# test-backend_cancel_acquisition_diversity is the same measurement on both
# antennas of every channel, its sources at the two-antenna L1, in four parts on
# seeds of its own (test-backend_cancel_acquisition_diversity_part<n>).
.PHONY: test-backend_cancel_acquisition test-backend_cancel_acquisition_no_source \
        test-backend_cancel_acquisition_diversity

CANCEL_ACQUISITION := build/backend_cancel_acquisition
CANCEL_ACQUISITION_PARTS := 0 1 2 3

test-backend_cancel_acquisition: backend-sim
	$(call acquisition_parts,test-backend_cancel_acquisition_part,$(CANCEL_ACQUISITION)/part,\
	  $(CANCEL_ACQUISITION_PARTS))

test-backend_cancel_acquisition_part%: backend-sim
	$(call acquisition_part,$(BACKEND_CASES),cancel_acquisition,$(CANCEL_ACQUISITION)/part$*,$*)

# The same parts without the sources' frames and with every CANCEL_CTRL.ENABLE
# clear, so the victims' bursts and noise meet no interference at all
CANCEL_ACQUISITION_NO_SOURCE := build/backend_cancel_acquisition_no_source

test-backend_cancel_acquisition_no_source: backend-sim
	$(call acquisition_parts,test-backend_cancel_acquisition_no_source_part,$(CANCEL_ACQUISITION_NO_SOURCE)/part,\
	  $(CANCEL_ACQUISITION_PARTS))

test-backend_cancel_acquisition_no_source_part%: VL_RUN_ARGS += +cancel=0
test-backend_cancel_acquisition_no_source_part%: backend-sim
	$(call acquisition_part,$(BACKEND_CASES) --without-sources,cancel_acquisition,$(CANCEL_ACQUISITION_NO_SOURCE)/part$*,$*)

CANCEL_ACQUISITION_DIVERSITY := build/backend_cancel_acquisition_diversity

test-backend_cancel_acquisition_diversity: backend-sim
	$(call acquisition_parts,test-backend_cancel_acquisition_diversity_part,$(CANCEL_ACQUISITION_DIVERSITY)/part,\
	  $(CANCEL_ACQUISITION_PARTS))

test-backend_cancel_acquisition_diversity_part%: backend-sim
	$(call acquisition_part,$(BACKEND_CASES),cancel_acquisition_diversity,$(CANCEL_ACQUISITION_DIVERSITY)/part$*,$*)
