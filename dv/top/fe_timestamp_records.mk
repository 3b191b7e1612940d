# Record time stamps through lrx_top for bursts starting in consecutive output periods

TESTS += fe_timestamp_records

test-fe_timestamp_records: e2e-sim
	@mkdir -p build/fe_timestamp_records
	$(PYTHON) dv/fe/fe_cases.py gen --test timestamp_records --out build/fe_timestamp_records
	$(call e2e_link,build/fe_timestamp_records/sim,test_fe_records,$(CURDIR)/dv/fe)
	build/fe_timestamp_records/sim $(VL_RUN_ARGS) +case+build/fe_timestamp_records/case.txt \
	  +adc+build/fe_timestamp_records/adc.bin
