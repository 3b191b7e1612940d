# Both antennas: B on some channels, enables changed in mid-stream, a full-scale
# tone on B beside a weak A, and the same words again with B disabled

TESTS += fe_antennas

test-fe_antennas:
	@mkdir -p build/fe_antennas
	@$(MAKE) --no-print-directory fe-sim
	$(PYTHON) dv/fe/fe_cases.py gen --test antennas --out build/fe_antennas
	$(FE_SIM) $(VL_RUN_ARGS) +case+build/fe_antennas/case.txt
	$(FE_SIM) $(VL_RUN_ARGS) +case+build/fe_antennas/case_alone.txt
	$(PYTHON) dv/fe/fe_cases.py check --test antennas --dir build/fe_antennas
