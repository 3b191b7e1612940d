# Record time stamps through lrx_top for bursts starting in consecutive output periods

TESTS += fe_timestamp_records

test-fe_timestamp_records:
	@mkdir -p build/fe_timestamp_records
	$(PYTHON) dv/fe/fe_cases.py gen --test timestamp_records --out build/fe_timestamp_records
	$(VERILATOR) $(VL_FLAGS) $(TOP_HARNESS_FLAGS) $(TOP_HARNESS_SOURCES) $(CURDIR)/dv/fe/test_fe_records.cpp \
	  --Mdir build/fe_timestamp_records -o sim > build/fe_timestamp_records/build.log
	build/fe_timestamp_records/sim $(VL_RUN_ARGS) +case+build/fe_timestamp_records/case.txt \
	  +adc+build/fe_timestamp_records/adc.bin
