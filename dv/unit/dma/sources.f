../../../rtl/pkg/lrx_pkg.sv
../../../rtl/backend/lrx_dma_pkg.sv
../../../rtl/common/lrx_fifo.sv
../../../rtl/common/lrx_ram_1r1w.sv
../../../rtl/backend/lrx_dma_buffer.sv
../../../rtl/backend/lrx_dma_issue.sv
../../../rtl/backend/lrx_dma_write.sv
../../../rtl/backend/lrx_dma_response.sv
../../../rtl/backend/lrx_dma.sv
tb_lrx_dma.sv
