[tasks]
prove

[options]
vcd_sim on
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL lrx_pkg.sv lrx_dma_pkg.sv lrx_fifo.sv lrx_dma_issue.sv lrx_dma_write.sv lrx_dma_response.sv lrx_dma_axi_formal.sv --top lrx_dma_axi_formal
prep -top lrx_dma_axi_formal
memory_map
opt -fast

[files]
../rtl/pkg/lrx_pkg.sv
../rtl/backend/lrx_dma_pkg.sv
../rtl/common/lrx_fifo.sv
../rtl/backend/lrx_dma_issue.sv
../rtl/backend/lrx_dma_write.sv
../rtl/backend/lrx_dma_response.sv
lrx_dma_axi_formal.sv
