# DMA ring ownership and AXI properties (the formal harness) under random traffic
TESTS += dma_props

DMA_PROPS_SOURCES := rtl/pkg/lrx_pkg.sv rtl/backend/lrx_dma_pkg.sv rtl/common/lrx_fifo.sv \
  rtl/common/lrx_ram_1r1w.sv rtl/backend/lrx_dma_buffer.sv rtl/backend/lrx_dma_issue.sv \
  rtl/backend/lrx_dma_write.sv rtl/backend/lrx_dma_response.sv rtl/backend/lrx_dma.sv

test-dma_props:
	@mkdir -p $(BUILD)/dma_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_dma_formal \
	  $(DMA_PROPS_SOURCES) -F $(SIM_MACROS_F) formal/lrx_dma_formal.sv formal/tb_lrx_dma_formal.sv \
	  --Mdir $(BUILD)/dma_props -o sim
	$(BUILD)/dma_props/sim $(VL_RUN_ARGS)
