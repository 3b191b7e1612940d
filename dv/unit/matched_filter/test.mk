# Matched-filter unit test against the bit-true model and the specification

MATCHED_FILTER_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv \
  -F rtl/sim_macros.f rtl/backend/lrx_matched_filter.sv
MATCHED_FILTER_MODEL := $(CURDIR)/dv/model/lrx_matched_filter.cpp $(CURDIR)/dv/model/lrx_common.cpp

TESTS += matched_filter

test-matched_filter:
	@mkdir -p build/matched_filter
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_matched_filter \
	  $(MATCHED_FILTER_SOURCES) dv/unit/matched_filter/tb_matched_filter.cpp $(MATCHED_FILTER_MODEL) \
	  -CFLAGS "-I$(CURDIR)/dv/unit/frontend -I$(CURDIR)/dv/model" --Mdir build/matched_filter -o sim
	build/matched_filter/sim $(VL_RUN_ARGS)
