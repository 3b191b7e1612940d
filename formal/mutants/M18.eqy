# Free-list reset loop running one index past the end of the array

[gold]
read_slang --top lrx_dma_buffer --blackboxed-module fakeregfile_64x64 rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/backend/lrx_dma_pkg.sv rtl/common/lrx_ram_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/backend/lrx_dma_buffer.sv
prep -top lrx_dma_buffer
memory_map

[gate]
read_slang --top lrx_dma_buffer --blackboxed-module fakeregfile_64x64 rtl/pkg/lrx_pkg.sv rtl/pkg/lrx_tables_pkg.sv rtl/backend/lrx_dma_pkg.sv rtl/common/lrx_ram_1r1w.sv rtl/macros/fakeregfile_64x64.sv build/mutants_equiv/src/M18/lrx_dma_buffer.sv
prep -top lrx_dma_buffer
memory_map

[strategy sat]
use sat
depth 5
