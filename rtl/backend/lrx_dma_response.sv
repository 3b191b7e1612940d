// DMA write responses. Responses come back in issue order, so an in-order
// list of the issued bursts tells which record each one answers. Data
// responses go back to the record banks, header responses advance the
// channel's done index, and both feed the events, the sticky header error and
// the interrupt coalescing.

module lrx_dma_response
  import lrx_pkg::*;
  import lrx_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic       [  IRQ_COUNT_W-1:0] i_irq_count,
    input logic       [IRQ_TIMEOUT_W-1:0] i_irq_timeout,
    input logic                           i_header_error_clear,
    input chan_mask_t                     i_ring_reset,

    // Bursts accepted by the address channel
    input logic       i_job_valid,
    input write_job_t i_job,

    // AXI4 write response
    input  logic [1:0] i_bresp,
    input  logic       i_bvalid,
    output logic       o_bready,

    // To the issue stage and the record banks
    output logic  o_response,
    output logic  o_data_response,
    output chan_t o_data_channel,
    output logic  o_data_bank,
    output logic  o_data_error,

    // Ring completion and status
    output ring_index_t [NUM_CHANNELS-1:0] o_done_index,
    output logic                           o_header_error,
    output chan_t                          o_header_error_channel,
    output ring_index_t                    o_header_error_index,
    output logic        [RECORD_SEQ_W-1:0] o_header_error_sequence,
    output logic                           o_irq_records,
    output chan_event_t                    o_bus_error,
    output chan_event_t                    o_record_done,

    output logic o_idle
);

  localparam logic [IRQ_TIMEOUT_W-1:0] AGE_MAX = '1;
  localparam int PENDING_COUNT_W = 16;

  // Issued bursts in order
  write_job_t                                     head;
  logic                                           list_empty;
  logic                                           list_full;
  logic       [$clog2(AXI_MAX_OUTSTANDING+1)-1:0] list_count;
  logic                                           response;

  lrx_fifo #(
      .WIDTH($bits(write_job_t)),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_outstanding (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_job_valid),
      .i_data (i_job),
      .o_full (list_full),
      .i_pop  (response),
      .o_data (head),
      .o_empty(list_empty),
      .o_count(list_count)
  );

  // BREADY is high whenever the block is out of reset
  assign o_bready = i_rst_n;
  assign response = i_bvalid && o_bready && !list_empty;

  logic error;
  logic header_response;
  assign error = i_bresp[1];
  assign header_response = response && head.header;

  assign o_response = response;
  assign o_data_response = response && !head.header;
  assign o_data_channel = head.channel;
  assign o_data_bank = head.bank;
  assign o_data_error = error;

  // Done index, events and header error
  ring_index_t [NUM_CHANNELS-1:0] done_r;
  chan_event_t                    bus_error_r;
  chan_event_t                    record_done_r;
  logic                           header_error_r;
  chan_t                          header_error_channel_r;
  ring_index_t                    header_error_index_r;
  logic        [RECORD_SEQ_W-1:0] header_error_sequence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r                  <= '0;
      bus_error_r             <= '0;
      record_done_r           <= '0;
      header_error_r          <= 1'b0;
      header_error_channel_r  <= '0;
      header_error_index_r    <= '0;
      header_error_sequence_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (i_ring_reset[channel]) begin
          done_r[channel] <= '0;
        end else if (header_response && head.channel == chan_t'(channel)) begin
          done_r[channel] <= done_r[channel] + 1'b1;
        end
      end

      bus_error_r.valid     <= response && error;
      bus_error_r.channel   <= head.channel;
      record_done_r.valid   <= header_response;
      record_done_r.channel <= head.channel;

      // The first error is kept, a new one in the clearing cycle wins
      if (header_response && error && (!header_error_r || i_header_error_clear)) begin
        header_error_r          <= 1'b1;
        header_error_channel_r  <= head.channel;
        header_error_index_r    <= head.index;
        header_error_sequence_r <= head.record_sequence;
      end else if (i_header_error_clear) begin
        header_error_r <= 1'b0;
      end
    end
  end

  assign o_done_index = done_r;
  assign o_bus_error = bus_error_r;
  assign o_record_done = record_done_r;
  assign o_header_error = header_error_r;
  assign o_header_error_channel = header_error_channel_r;
  assign o_header_error_index = header_error_index_r;
  assign o_header_error_sequence = header_error_sequence_r;

  // Interrupt coalescing
  logic [PENDING_COUNT_W-1:0] unsignalled_r;
  logic [PENDING_COUNT_W-1:0] unsignalled_sum;
  logic [  IRQ_TIMEOUT_W-1:0] age_r;
  logic                       fire;
  logic                       irq_r;

  assign unsignalled_sum = unsignalled_r + PENDING_COUNT_W'(header_response);
  assign fire = unsignalled_sum != '0
      && ((i_irq_count != '0 && unsignalled_sum >= PENDING_COUNT_W'(i_irq_count))
          || (i_irq_timeout != '0 && unsignalled_r != '0 && age_r >= i_irq_timeout));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unsignalled_r <= '0;
      age_r         <= '0;
      irq_r         <= 1'b0;
    end else begin
      irq_r <= fire;
      if (fire) begin
        unsignalled_r <= '0;
        age_r         <= '0;
      end else begin
        unsignalled_r <= (unsignalled_sum == '1) ? unsignalled_r : unsignalled_sum;
        if (unsignalled_sum == '0) begin
          age_r <= '0;
        end else if (age_r != AGE_MAX) begin
          age_r <= age_r + 1'b1;
        end
      end
    end
  end

  assign o_irq_records = irq_r;
  assign o_idle = list_empty;

  logic unused_list;
  assign unused_list = ^{list_full, list_count, head.first_entry, head.beats, i_bresp[0]};

`ifndef SYNTHESIS
  response_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> !list_empty)
  else $error("lrx_dma_response: write response with no burst outstanding");

  record_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   header_response |-> head.index == done_r[head.channel])
  else
    $error(
        "lrx_dma_response: header of index %0d answered while done index is %0d",
        head.index,
        done_r[head.channel]
    );

  list_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !list_full)
  else $error("lrx_dma_response: more than %0d bursts outstanding", AXI_MAX_OUTSTANDING);
`endif

endmodule
