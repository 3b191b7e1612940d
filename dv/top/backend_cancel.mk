# The adjacent-channel interference canceller at the full boundary rate, every
# channel in its own slot of sixteen, so a period lasts 640 cycles.
# backend_cancel runs its samples twice, with every CANCEL_CTRL.ENABLE clear and
# with the scenario's victims, each run against the model, and
# dv/backend/compare_cancel.py compares the two runs frame by frame. The other
# four run with cancellation on, and where the Interface specification says a
# victim is not cancelled they also hold its records against the model with
# cancellation off.
TESTS += backend_cancel backend_cancel_back_to_back backend_cancel_silent backend_cancel_retune \
         backend_cancel_pairs
# Plain build in make test COVERAGE=1 (Verification document, section CI time)
UNINSTRUMENTED_TESTS += backend_cancel backend_cancel_back_to_back backend_cancel_silent backend_cancel_pairs

test-backend_cancel: backend-sim
	$(BACKEND_CASES) cancel --out build/backend_cancel
	$(BACKEND_SIM) $(call backend_cover_args,off) +case=build/backend_cancel +cancel=0 \
	  +records=build/backend_cancel/records_off.txt
	$(BACKEND_SIM) $(call backend_cover_args,on) +case=build/backend_cancel +cancel=1 \
	  +records=build/backend_cancel/records_on.txt
	$(PYTHON) dv/backend/compare_cancel.py build/backend_cancel

test-backend_cancel_back_to_back test-backend_cancel_silent test-backend_cancel_retune \
  test-backend_cancel_pairs: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$*
