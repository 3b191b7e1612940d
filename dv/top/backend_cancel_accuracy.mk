# Victim symbol error rate with cancellation at L1, outside make test. Eight pairs on all sixteen
# channels at the full boundary rate (640-cycle periods), three rounds of one source frame and one
# victim frame each. backend_cancel_accuracy runs on one antenna, and backend_cancel_accuracy_diversity
# on both antennas of every channel with its victims at the two-antenna 1e-2 point and its sources at
# the two-antenna L1. dv/backend/check_cancel_accuracy.py counts the errors of each side against the
# float model's rate with cancellation.
.PHONY: test-backend_cancel_accuracy test-backend_cancel_accuracy_diversity

test-backend_cancel_accuracy test-backend_cancel_accuracy_diversity: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$* +records=build/backend_$*/records.txt +verdict=0
	$(PYTHON) dv/backend/check_cancel_accuracy.py build/backend_$*
