# DMA AXI path properties (the formal harness) under random bursts, headers and slave
TESTS += dma_axi_props

test-dma_axi_props:
	@mkdir -p $(BUILD)/dma_axi_props
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_lrx_dma_axi_formal \
	  rtl/pkg/lrx_pkg.sv rtl/backend/lrx_dma_pkg.sv rtl/common/lrx_fifo.sv \
	  rtl/backend/lrx_dma_issue.sv rtl/backend/lrx_dma_write.sv rtl/backend/lrx_dma_response.sv \
	  formal/lrx_dma_axi_formal.sv formal/tb_lrx_dma_axi_formal.sv \
	  --Mdir $(BUILD)/dma_axi_props -o sim
	$(BUILD)/dma_axi_props/sim $(VL_RUN_ARGS)
