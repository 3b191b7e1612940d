# Payload record order properties (the formal harness) under random traffic
TESTS += payload_props

PAYLOAD_PROPS_SOURCES := rtl/pkg/lrx_pkg.sv rtl/common/lrx_fifo.sv rtl/common/lrx_ram_sp.sv \
  rtl/backend/lrx_rs_decoder_pkg.sv rtl/backend/lrx_payload_pkg.sv rtl/backend/lrx_job_queue.sv \
  rtl/backend/lrx_payload_erasure.sv rtl/backend/lrx_payload_drain.sv rtl/backend/lrx_payload.sv

test-payload_props:
	@mkdir -p $(BUILD)/payload_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_payload_formal \
	  $(PAYLOAD_PROPS_SOURCES) -F $(SIM_MACROS_F) formal/lrx_payload_formal.sv \
	  formal/tb_lrx_payload_formal.sv --Mdir $(BUILD)/payload_props -o sim
	$(BUILD)/payload_props/sim $(VL_RUN_ARGS)
