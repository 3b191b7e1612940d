# Erasure decoding at the full boundary rate. Each scenario runs twice on the
# same samples, with erasure decoding off and on, each run against the model,
# and dv/backend/compare_erasure.py compares the two runs codeword by codeword.
# backend_erasure sends symbols near a sector edge at 40 dB (13 frames on four
# channels), backend_erasure_noisy 16 frames at 16.5 dB whose final codewords
# fall in the three bands of the check syndromes. backend_erasure_noisy_full
# sends 192 such frames on eight channels and is not part of make test.
TESTS += backend_erasure backend_erasure_noisy
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += backend_erasure_noisy

test-backend_erasure test-backend_erasure_noisy test-backend_erasure_noisy_full: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(call backend_cover_args,off) +case=build/backend_$* +erasure=0 \
	  +records=build/backend_$*/records_off.txt
	$(BACKEND_SIM) $(call backend_cover_args,on) +case=build/backend_$* +erasure=1 \
	  +records=build/backend_$*/records_on.txt
	$(PYTHON) dv/backend/compare_erasure.py build/backend_$*
