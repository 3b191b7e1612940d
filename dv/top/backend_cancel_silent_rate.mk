# Victim symbol error rate with a silent source, cancellation off and on, one antenna, outside make
# test. Eight pairs at the full boundary rate, half of the sources silent since the enable and half
# with their frames at L1 ended before each victim frame. The samples run twice, with every
# CANCEL_CTRL.ENABLE clear and with the victims, and dv/backend/check_cancel_silent_rate.py holds the
# rate with cancellation to the rate without it.
.PHONY: test-backend_cancel_silent_rate

test-backend_cancel_silent_rate: backend-sim
	$(BACKEND_CASES) cancel_silent_rate --out build/backend_cancel_silent_rate
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_cancel_silent_rate +cancel=0 \
	  +records=build/backend_cancel_silent_rate/records_off.txt +verdict=0
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_cancel_silent_rate +cancel=1 \
	  +records=build/backend_cancel_silent_rate/records_on.txt +verdict=0
	$(PYTHON) dv/backend/check_cancel_silent_rate.py build/backend_cancel_silent_rate
