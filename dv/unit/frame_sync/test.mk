TESTS += frame_sync
# The testbenches write no coverage data, so make test COVERAGE=1 runs them in the plain build
UNINSTRUMENTED_TESTS += frame_sync frame_sync_directed

FRAME_SYNC_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv \
  rtl/common/lrx_cordic.sv rtl/backend/lrx_frame_sync_rotor.sv rtl/backend/lrx_frame_sync_remap.sv \
  rtl/backend/lrx_frame_sync_header.sv rtl/backend/lrx_frame_sync_correlator.sv \
  rtl/backend/lrx_frame_sync.sv

test-frame_sync:
	@mkdir -p $(BUILD)/frame_sync
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_frame_sync \
	  -CFLAGS -I$(CURDIR)/dv/unit/frame_sync -CFLAGS -I$(CURDIR)/dv/unit/detector \
	  $(FRAME_SYNC_SOURCES) -F rtl/sim_macros.f \
	  dv/unit/frame_sync/tb_frame_sync.cpp --Mdir $(BUILD)/frame_sync -o sim
	$(BUILD)/frame_sync/sim $(VL_RUN_ARGS)

TESTS += frame_sync_directed

test-frame_sync_directed:
	@mkdir -p $(BUILD)/frame_sync_directed
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_frame_sync \
	  -CFLAGS -I$(CURDIR)/dv/unit/frame_sync -CFLAGS -I$(CURDIR)/dv/unit/detector \
	  $(FRAME_SYNC_SOURCES) -F rtl/sim_macros.f \
	  dv/unit/frame_sync/tb_frame_sync_directed.cpp --Mdir $(BUILD)/frame_sync_directed -o sim
	$(BUILD)/frame_sync_directed/sim $(VL_RUN_ARGS)
