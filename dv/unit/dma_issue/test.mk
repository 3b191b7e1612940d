TESTS += dma_issue

DMA_ISSUE_SOURCES := rtl/pkg/lrx_pkg.sv rtl/backend/lrx_dma_pkg.sv rtl/common/lrx_fifo.sv \
  rtl/common/lrx_ram_1r1w.sv rtl/backend/lrx_dma_buffer.sv rtl/backend/lrx_dma_issue.sv \
  rtl/backend/lrx_dma_write.sv rtl/backend/lrx_dma_response.sv rtl/backend/lrx_dma.sv
DMA_ISSUE_SCENARIOS := wait_for_valid header_order

test-dma_issue:
	@mkdir -p build/dma_issue
	$(VERILATOR) $(VL_FLAGS) --binary --top-module tb_dma_issue $(DMA_ISSUE_SOURCES) \
	  -F rtl/sim_macros.f dv/unit/dma_issue/tb_dma_issue.sv --Mdir build/dma_issue -o sim
	@status=0; \
	for scenario in $(DMA_ISSUE_SCENARIOS); do \
	  echo "dma_issue: $$scenario"; \
	  build/dma_issue/sim $(VL_RUN_ARGS) +scenario=$$scenario || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "FAIL: dma_issue scenarios failed"; exit 1; fi; \
	echo "PASS"
