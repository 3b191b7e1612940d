TESTS += rs_decoder

RS_DECODER_SOURCES := rtl/pkg/lrx_pkg.sv rtl/backend/lrx_rs_decoder_pkg.sv rtl/backend/lrx_rs_bm.sv \
  rtl/backend/lrx_rs_chien.sv rtl/backend/lrx_rs_decoder.sv

test-rs_decoder:
	@mkdir -p build/rs_decoder
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_rs_decoder $(RS_DECODER_SOURCES) \
	  $(CURDIR)/dv/unit/rs_decoder/tb_rs_decoder.cpp -CFLAGS -I$(CURDIR)/dv/unit/rs_decoder \
	  --Mdir build/rs_decoder -o sim
	build/rs_decoder/sim $(VL_RUN_ARGS) +vectors=dv/tests/cases/rs_vectors.txt
