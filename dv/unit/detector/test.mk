TESTS += detector

DETECTOR_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_cordic.sv \
  rtl/backend/lrx_detector_scale.sv rtl/backend/lrx_detector_rotor.sv rtl/backend/lrx_detector.sv

test-detector:
	@mkdir -p build/detector
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_detector \
	  -CFLAGS -I$(CURDIR)/dv/unit/detector $(DETECTOR_SOURCES) \
	  dv/unit/detector/tb_detector.cpp --Mdir build/detector -o sim
	build/detector/sim $(VL_RUN_ARGS)
