TESTS += payload

PAYLOAD_SOURCES := rtl/pkg/lrx_pkg.sv rtl/common/lrx_fifo.sv rtl/common/lrx_ram_sp.sv \
  rtl/backend/lrx_rs_decoder_pkg.sv rtl/backend/lrx_payload_pkg.sv rtl/backend/lrx_job_queue.sv \
  rtl/backend/lrx_payload_erasure.sv rtl/backend/lrx_payload_drain.sv rtl/backend/lrx_payload.sv rtl/backend/lrx_rs_bm_step.sv rtl/backend/lrx_rs_errata_bm.sv \
  rtl/backend/lrx_rs_bm.sv \
  rtl/backend/lrx_rs_chien.sv rtl/backend/lrx_rs_decoder.sv dv/unit/payload/tb_payload_top.sv

test-payload:
	@mkdir -p build/payload
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module tb_payload_top $(PAYLOAD_SOURCES) \
	  -F rtl/sim_macros.f $(CURDIR)/dv/unit/payload/tb_payload.cpp \
	  -CFLAGS -I$(CURDIR)/dv/unit/rs_decoder --Mdir build/payload -o sim
	build/payload/sim $(VL_RUN_ARGS)
