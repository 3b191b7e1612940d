# Victim symbol error rate with a silent source, cancellation off and on, outside make test. Eight
# pairs at the full boundary rate, half of the sources silent since the enable and half with their
# frames at L1 ended before each victim frame. backend_cancel_silent_rate runs on one antenna and
# backend_cancel_silent_rate_diversity on both. The samples run twice, with every CANCEL_CTRL.ENABLE
# clear and with the victims, and dv/backend/check_cancel_silent_rate.py holds the rate with
# cancellation to the rate without it.
.PHONY: test-backend_cancel_silent_rate test-backend_cancel_silent_rate_diversity

test-backend_cancel_silent_rate test-backend_cancel_silent_rate_diversity: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$* +cancel=0 +records=build/backend_$*/records_off.txt \
	  +verdict=0
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$* +cancel=1 +records=build/backend_$*/records_on.txt \
	  +verdict=0
	$(PYTHON) dv/backend/check_cancel_silent_rate.py build/backend_$*
