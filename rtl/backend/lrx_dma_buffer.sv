// DMA write-data buffer: 64 beats of data and strobes, a free list of entries
// and a link per entry that chains the beats of one burst. Entries are taken
// in free-list order as beats arrive and go back as their beats are read, so
// bursts can leave in any order.

module lrx_dma_buffer
  import lrx_pkg::*;
  import lrx_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Beat in, into the next free entry
    output logic                    o_free_available,
    output entry_t                  o_free_entry,
    input  logic                    i_write,
    input  logic   [AXI_DATA_W-1:0] i_write_data,
    input  logic   [AXI_STRB_W-1:0] i_write_strobe,
    input  logic                    i_link,
    input  entry_t                  i_link_from,

    // Beat out, the entry goes back to the free list
    input  logic                    i_read,
    input  entry_t                  i_read_entry,
    output logic   [AXI_DATA_W-1:0] o_read_data,
    output logic   [AXI_STRB_W-1:0] o_read_strobe,
    output entry_t                  o_read_next
);

  // Free list
  entry_t                      free_list_r  [BUFFER_DEPTH];
  entry_t                      free_head_r;
  entry_t                      free_tail_r;
  logic   [BUFFER_COUNT_W-1:0] free_count_r;

  assign o_free_available = free_count_r != '0;
  assign o_free_entry = free_list_r[free_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < BUFFER_DEPTH; index++) begin
        free_list_r[index] <= entry_t'(index);
      end
      free_head_r  <= '0;
      free_tail_r  <= '0;
      free_count_r <= BUFFER_COUNT_W'(BUFFER_DEPTH);
    end else begin
      if (i_write) begin
        free_head_r <= free_head_r + 1'b1;
      end
      if (i_read) begin
        free_list_r[free_tail_r] <= i_read_entry;
        free_tail_r <= free_tail_r + 1'b1;
      end
      if (i_write && !i_read) begin
        free_count_r <= free_count_r - 1'b1;
      end else if (i_read && !i_write) begin
        free_count_r <= free_count_r + 1'b1;
      end
    end
  end

  // Entry chain
  entry_t link_r[BUFFER_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_link) begin
      link_r[i_link_from] <= o_free_entry;
    end
  end

  assign o_read_next = link_r[i_read_entry];

  // Data and strobes
  lrx_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_data_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(o_free_entry),
      .i_wr_data(i_write_data),
      .i_rd_en  (i_read),
      .i_rd_addr(i_read_entry),
      .o_rd_data(o_read_data)
  );

  lrx_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(AXI_STRB_W)
  ) u_strobe_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(o_free_entry),
      .i_wr_data(i_write_strobe),
      .i_rd_en  (i_read),
      .i_rd_addr(i_read_entry),
      .o_rd_data(o_read_strobe)
  );

`ifndef SYNTHESIS
  overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> free_count_r != '0)
  else $error("lrx_dma_buffer: write-data buffer overflow");

  free_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   free_count_r <= BUFFER_COUNT_W'(BUFFER_DEPTH)
                   && !(i_read && free_count_r == BUFFER_COUNT_W'(BUFFER_DEPTH)))
  else $error("lrx_dma_buffer: free list holds %0d entries", free_count_r);
`endif

endmodule
