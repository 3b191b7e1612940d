# Detector masking properties (the formal harness) under random symbols, masks and stalls
TESTS += detector_diversity_props

test-detector_diversity_props:
	@mkdir -p $(BUILD)/detector_diversity_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_detector_diversity_formal \
	  rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_cordic.sv \
	  rtl/backend/lrx_detector_rotor.sv rtl/backend/lrx_detector_scale.sv rtl/backend/lrx_detector.sv \
	  formal/lrx_detector_diversity_formal.sv formal/tb_lrx_detector_diversity_formal.sv \
	  --Mdir $(BUILD)/detector_diversity_props -o sim
	$(BUILD)/detector_diversity_props/sim $(VL_RUN_ARGS)
