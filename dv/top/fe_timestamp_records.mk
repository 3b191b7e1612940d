# Record time stamps through lrx_top for bursts starting in consecutive output periods

TESTS += fe_timestamp_records

# make test COVERAGE=1 runs it in the plain build with no coverage instance. The
# other lrx_top tests hit every line, branch and cover point that it hits, and
# the plain end-to-end model is built for the two-antenna cases anyway.
UNINSTRUMENTED_TESTS += fe_timestamp_records

test-fe_timestamp_records: e2e-sim
	@mkdir -p build/fe_timestamp_records
	$(PYTHON) dv/fe/fe_cases.py gen --test timestamp_records --out build/fe_timestamp_records
	$(call e2e_link,build/fe_timestamp_records/sim,test_fe_records,$(CURDIR)/dv/fe)
	build/fe_timestamp_records/sim $(VL_RUN_ARGS) +case+build/fe_timestamp_records/case.txt \
	  +adc+build/fe_timestamp_records/adc.bin
