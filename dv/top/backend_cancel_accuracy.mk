# Victim symbol error rate with cancellation at L1, one antenna, outside make
# test. Eight pairs on all sixteen channels at the full boundary rate (640-cycle
# periods), three rounds of one source frame and one victim frame each.
# dv/backend/check_cancel_accuracy.py counts the errors of each side against the
# float model's rate from the canceller float study.
.PHONY: test-backend_cancel_accuracy

test-backend_cancel_accuracy: backend-sim
	$(BACKEND_CASES) cancel_accuracy --out build/backend_cancel_accuracy
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_cancel_accuracy \
	  +records=build/backend_cancel_accuracy/records.txt +verdict=0
	$(PYTHON) dv/backend/check_cancel_accuracy.py build/backend_cancel_accuracy
