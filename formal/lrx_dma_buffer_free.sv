// Stand-in for lrx_dma_buffer in the DMA proofs, so that the solver carries
// no free list, link array or data RAMs. Its outputs are left undriven. The
// frontend drives them with x and the optimizer folds them to constants, so
// the free list reads as always empty and no job ever buffers a data beat
// (Formal proofs document, section DMA).
module lrx_dma_buffer
  import lrx_pkg::*;
  import lrx_dma_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_free_available,
    output entry_t                  o_free_entry,
    input  logic                    i_write,
    input  logic   [AXI_DATA_W-1:0] i_write_data,
    input  logic   [AXI_STRB_W-1:0] i_write_strobe,
    input  logic                    i_link,
    input  entry_t                  i_link_from,
    input  logic                    i_read,
    input  entry_t                  i_read_entry,
    output logic   [AXI_DATA_W-1:0] o_read_data,
    output logic   [AXI_STRB_W-1:0] o_read_strobe,
    output entry_t                  o_read_next
);
endmodule
