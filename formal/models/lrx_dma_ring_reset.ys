# lrx_dma with tokens on channel 0, free rings and slave, and the ring lock of the register block
read_slang -DFORMAL ../rtl/pkg/lrx_pkg.sv ../rtl/backend/lrx_dma_pkg.sv ../rtl/common/lrx_fifo.sv ../rtl/common/lrx_ram_1r1w.sv ../rtl/macros/fakeregfile_32x46.sv ../rtl/macros/fakeregfile_64x64.sv lrx_dma_buffer_free.sv ../rtl/backend/lrx_dma_issue.sv ../rtl/backend/lrx_dma_write.sv ../rtl/backend/lrx_dma_response.sv ../rtl/backend/lrx_dma.sv lrx_dma_formal.sv --top lrx_dma_formal -G CHANNEL_BITS=0 -G HOST_SETTLE=5 -G RECORD_BEATS=1 -G ALL_COVERS=0
cutpoint a:anyseq
prep -top lrx_dma_formal
memory_map
opt -fast
flatten
opt -full
splitcells
splitnets -driver
opt_clean

# Map the logic to gates. This takes about a fifth off this search, but it made
# the other DMA and payload searches slower.
techmap
opt -fast
abc
opt_clean
