# Symbol error rate of the back end at the float model's SER point. The CI run
# sends one 996-byte frame (four full codewords) per channel, and
# backend_accuracy_full two 2,000-byte frames. backend_accuracy_diversity sends
# one 996-byte frame per channel on two equal branches at the float model's SER
# point for two antennas.
TESTS += backend_accuracy backend_accuracy_diversity
# Measured without coverage instrumentation and without a coverage instance (see dv/top/backend_common.mk)
UNINSTRUMENTED_TESTS += backend_accuracy backend_accuracy_diversity

test-backend_accuracy test-backend_accuracy_full test-backend_accuracy_diversity: test-backend_%: backend-sim
	$(BACKEND_CASES) $* --out build/backend_$*
	$(BACKEND_SIM) $(VL_RUN_ARGS) +case=build/backend_$* +records=build/backend_$*/records.txt +verdict=0
	$(PYTHON) dv/backend/check_accuracy.py build/backend_$*
