TESTS += frame_sync
# The testbenches write no coverage data, so make test COVERAGE=1 runs them in the plain build
UNINSTRUMENTED_TESTS += frame_sync frame_sync_directed

FRAME_SYNC_SOURCES := rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/common/lrx_ram_sp.sv \
  rtl/common/lrx_cordic.sv rtl/backend/lrx_frame_sync_rotor.sv rtl/backend/lrx_frame_sync_remap.sv \
  rtl/backend/lrx_frame_sync_header.sv rtl/backend/lrx_frame_sync_correlator.sv \
  rtl/backend/lrx_frame_sync.sv
# The bit-true frame sync runs beside the testbenches' own reference for o_header_due
FRAME_SYNC_MODEL_CLASSES := lrx_frame_sync lrx_common lrx_detector
FRAME_SYNC_MODEL := $(addprefix dv/model/,$(addsuffix .cpp,$(FRAME_SYNC_MODEL_CLASSES)))

# Both testbenches drive the same model, so it is built once under a lock, one
# model per set of simulator flags, and frame_sync_directed links its own bench
# against it (scripts/vl_link.mk)
FRAME_SYNC_SIM_DIR := $(BUILD)/frame_sync_sim/$(shell echo '$(VL_FLAGS)' | md5sum | cut -c1-8)
FRAME_SYNC_DEPS := $(FRAME_SYNC_SOURCES) rtl/sim_macros.f $(wildcard rtl/macros/*.sv) \
  $(wildcard dv/unit/frame_sync/*.cpp dv/unit/frame_sync/*.h dv/unit/detector/*.h) \
  $(FRAME_SYNC_MODEL) dv/model/lrx_model.h dv/model/lrx_tables.h

.PHONY: frame-sync-sim test-frame_sync test-frame_sync_directed

frame-sync-sim:
	@mkdir -p $(FRAME_SYNC_SIM_DIR)
	@flock $(FRAME_SYNC_SIM_DIR)/.lock $(MAKE) --no-print-directory $(FRAME_SYNC_SIM_DIR)/sim

$(FRAME_SYNC_SIM_DIR)/sim: $(FRAME_SYNC_DEPS)
	$(VERILATOR) $(VL_FLAGS) --cc --exe --build --top-module lrx_frame_sync \
	  -CFLAGS -I$(CURDIR)/dv/unit/frame_sync -CFLAGS -I$(CURDIR)/dv/unit/detector \
	  $(FRAME_SYNC_SOURCES) -F rtl/sim_macros.f \
	  dv/unit/frame_sync/tb_frame_sync.cpp $(FRAME_SYNC_MODEL) --Mdir $(FRAME_SYNC_SIM_DIR) -o sim

test-frame_sync: frame-sync-sim
	$(FRAME_SYNC_SIM_DIR)/sim $(VL_RUN_ARGS)

TESTS += frame_sync_directed

test-frame_sync_directed: frame-sync-sim
	@mkdir -p $(BUILD)/frame_sync_directed
	flock $(FRAME_SYNC_SIM_DIR)/.lock $(MAKE) --no-print-directory -C $(FRAME_SYNC_SIM_DIR) -f Vlrx_frame_sync.mk \
	  -f $(CURDIR)/scripts/vl_link.mk link $(VL_MAKE_OPT) LINK_OUT=$(CURDIR)/$(BUILD)/frame_sync_directed/sim \
	  LINK_CLASSES="tb_frame_sync_directed $(FRAME_SYNC_MODEL_CLASSES)" LINK_DIRS=$(CURDIR)/dv/unit/frame_sync
	$(BUILD)/frame_sync_directed/sim $(VL_RUN_ARGS)
