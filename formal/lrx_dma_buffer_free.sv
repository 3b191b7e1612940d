// Write-data buffer stand-in for the DMA proofs. It keeps no contents and no
// free list. Its read word, strobes, links and free entry are free in every
// cycle, and it offers a free entry in any cycle in which the real buffer
// could, that is while fewer than BUFFER_DEPTH beats are held.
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

  // The frontend keeps the attribute but drives these wires with x, which the
  // optimizer can fold to a constant. Every script that reads this file
  // therefore runs cutpoint a:anyseq straight after reading the design.
  (* anyseq *) logic free_offered;
  (* anyseq *) entry_t free_entry;
  (* anyseq *) logic [AXI_DATA_W-1:0] read_data;
  (* anyseq *) logic [AXI_STRB_W-1:0] read_strobe;
  (* anyseq *) entry_t read_next;

  // Beats held
  logic [BUFFER_COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + BUFFER_COUNT_W'(i_write) - BUFFER_COUNT_W'(i_read);
    end
  end

  assign o_free_available = free_offered && held_r != BUFFER_COUNT_W'(BUFFER_DEPTH);
  assign o_free_entry = free_entry;
  assign o_read_data = read_data;
  assign o_read_strobe = read_strobe;
  assign o_read_next = read_next;

  // Contents are not modelled
  logic unused_inputs;
  assign unused_inputs = ^{i_write_data, i_write_strobe, i_link, i_link_from, i_read_entry};

`ifdef FORMAL
  // The DMA writes only into an offered entry and reads only held beats
  always_comb begin
    if (i_rst_n) begin
      if (i_write) assert (o_free_available);
      if (i_read) assert (held_r != '0);
      cover (i_write);
    end
  end
`endif

endmodule
