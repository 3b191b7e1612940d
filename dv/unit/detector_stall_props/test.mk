# Detector stall properties (the formal harness) under random symbols and decision stalls
TESTS += detector_stall_props

test-detector_stall_props:
	@mkdir -p $(BUILD)/detector_stall_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_detector_stall_formal \
	  rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_cordic.sv \
	  rtl/backend/lrx_detector_rotor.sv rtl/backend/lrx_detector_scale.sv rtl/backend/lrx_detector.sv \
	  formal/lrx_detector_stall_formal.sv formal/tb_lrx_detector_stall_formal.sv \
	  --Mdir $(BUILD)/detector_stall_props -o sim
	$(BUILD)/detector_stall_props/sim $(VL_RUN_ARGS)
