TESTS += framegen
# No simulation model, nothing to instrument
UNINSTRUMENTED_TESTS += framegen

test-framegen:
	@mkdir -p build/framegen
	$(PYTHON) dv/pymodel/test_framegen.py
	$(PYTHON) scripts/gen_tables.py --check build/framegen
