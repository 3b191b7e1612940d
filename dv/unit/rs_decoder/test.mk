TESTS += rs_decoder
# The testbench writes no coverage data, so make test COVERAGE=1 runs it in the plain build
UNINSTRUMENTED_TESTS += rs_decoder

RS_DECODER_SOURCES := rtl/pkg/lrx_pkg.sv rtl/backend/lrx_rs_decoder_pkg.sv \
  $(filter-out rtl/backend/lrx_rs_decoder_pkg.sv,$(sort $(wildcard rtl/backend/lrx_rs_*.sv)))

# The testbench compares every result with the bit-true model's decoder
test-rs_decoder:
	@mkdir -p build/rs_decoder
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_rs_decoder $(RS_DECODER_SOURCES) \
	  $(CURDIR)/dv/unit/rs_decoder/tb_rs_decoder.cpp $(CURDIR)/dv/model/lrx_common.cpp \
	  -CFLAGS "-I$(CURDIR)/dv/unit/rs_decoder -I$(CURDIR)/dv/model" \
	  --Mdir build/rs_decoder -o sim
	build/rs_decoder/sim $(VL_RUN_ARGS) +vectors=dv/tests/cases/rs_vectors.txt \
	  +erasure_vectors=dv/tests/cases/rs_vectors_erasure.txt +design=doc/design/rs_decoder.rst
