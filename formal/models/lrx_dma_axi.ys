# DMA issue, write and response stages
read_slang -DFORMAL ../rtl/pkg/lrx_pkg.sv ../rtl/backend/lrx_dma_pkg.sv ../rtl/common/lrx_fifo.sv ../rtl/backend/lrx_dma_issue.sv ../rtl/backend/lrx_dma_write.sv ../rtl/backend/lrx_dma_response.sv lrx_dma_axi_formal.sv --top lrx_dma_axi_formal
prep -top lrx_dma_axi_formal
memory_map
opt -fast
