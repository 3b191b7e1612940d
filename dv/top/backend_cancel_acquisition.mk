# Victim burst acquisition at Es/N0 = 15 dB with the interference canceller on eight
# pairs at L1, outside make test. Four parts of cancel_acquisition, each on its own
# seed with 16 victim bursts and 16 noise bursts per victim inside one source frame,
# checked on their sum by dv/backend/combine_acquisition.py like
# test-backend_acquisition_4096. A part can also run alone as
# test-backend_cancel_acquisition_part<n>.
.PHONY: test-backend_cancel_acquisition

CANCEL_ACQUISITION := build/backend_cancel_acquisition
CANCEL_ACQUISITION_PARTS := 0 1 2 3

test-backend_cancel_acquisition: backend-sim
	$(call acquisition_parts,test-backend_cancel_acquisition_part,$(CANCEL_ACQUISITION)/part,\
	  $(CANCEL_ACQUISITION_PARTS))

test-backend_cancel_acquisition_part%: backend-sim
	$(call acquisition_part,$(BACKEND_CASES),cancel_acquisition,$(CANCEL_ACQUISITION)/part$*,$*)
