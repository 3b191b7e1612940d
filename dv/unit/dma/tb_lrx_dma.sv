// Flat-port wrapper of lrx_dma for the C++ testbench
module tb_lrx_dma
  import lrx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_debug,

    // Configuration
    input logic                    i_dma_enable,
    input logic [  AXI_ADDR_W-1:0] i_ring_base         [NUM_CHANNELS],
    input logic [ RING_LOG2_W-1:0] i_ring_log2_slots   [NUM_CHANNELS],
    input logic [RING_INDEX_W-1:0] i_free_index        [NUM_CHANNELS],
    input logic [             7:0] i_irq_count,
    input logic [            23:0] i_irq_timeout,
    input logic                    i_header_error_clear,
    input logic [NUM_CHANNELS-1:0] i_ring_reset,

    // Token
    input  logic                         i_valid,
    input  logic     [              1:0] i_kind,
    input  logic     [       CHAN_W-1:0] i_channel,
    input  logic     [SLOT_OFFSET_W-1:0] i_offset,
    input  logic                         i_burst_first,
    input  logic                         i_burst_last,
    input  logic                         i_final_codeword,
    input  logic     [   AXI_STRB_W-1:0] i_strobe,
    input  logic     [   AXI_DATA_W-1:0] i_data,
    input  logic     [              1:0] i_status,
    input  logic     [             15:0] i_corrected_bytes,
    input  logic     [             15:0] i_failed_codewords,
    input  logic                         i_errata_corrected,
    input  logic                         i_conflict,
    input  logic     [       TIME_W-1:0] i_time_stamp,
    input  logic     [     LENGTH_W-1:0] i_length,
    input  logic     [       TYPE_W-1:0] i_frame_type,
    input  logic     [        SEQ_W-1:0] i_frame_sequence,
    input  logic     [     TIMING_W-1:0] i_timing,
    input  logic     [      ANGLE_W-1:0] i_frequency,
    input  logic     [      POWER_W-1:0] i_power,
    input  logic     [      POWER_W-1:0] i_power_b,
    input  weights_t                     i_weights,
    input  logic                         i_reference,
    output logic                         o_ready,

    // AXI
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic [           3:0] o_awqos,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    input  logic                  i_bvalid,
    output logic                  o_bready,

    // Status
    output logic [RING_INDEX_W-1:0] o_alloc_index           [NUM_CHANNELS],
    output logic [RING_INDEX_W-1:0] o_done_index            [NUM_CHANNELS],
    output logic                    o_dma_idle,
    output logic                    o_header_error,
    output logic [      CHAN_W-1:0] o_header_error_channel,
    output logic [RING_INDEX_W-1:0] o_header_error_index,
    output logic [RECORD_SEQ_W-1:0] o_header_error_sequence,
    output logic                    o_irq_records,
    output logic                    o_ring_full_drop_valid,
    output logic [      CHAN_W-1:0] o_ring_full_drop_channel,
    output logic                    o_bus_error_valid,
    output logic [      CHAN_W-1:0] o_bus_error_channel,
    output logic                    o_record_done_valid,
    output logic [      CHAN_W-1:0] o_record_done_channel
);

  backend_cfg_t                     cfg;
  record_token_t                    token;
  ring_index_t   [NUM_CHANNELS-1:0] alloc_index;
  ring_index_t   [NUM_CHANNELS-1:0] done_index;
  chan_event_t                      ring_full_drop;
  chan_event_t                      bus_error;
  chan_event_t                      record_done;

  always_comb begin
    cfg = '0;
    cfg.dma_enable = i_dma_enable;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ring_base[channel] = i_ring_base[channel];
      cfg.ring_log2_slots[channel] = i_ring_log2_slots[channel];
      cfg.free_index[channel] = i_free_index[channel];
      o_alloc_index[channel] = alloc_index[channel];
      o_done_index[channel] = done_index[channel];
    end
    cfg.irq_count = i_irq_count;
    cfg.irq_timeout = i_irq_timeout;
    cfg.header_error_clear = i_header_error_clear;
    cfg.ring_reset = i_ring_reset;

    token = '0;
    token.kind = record_kind_e'(i_kind);
    token.channel = i_channel;
    token.offset = i_offset;
    token.burst_first = i_burst_first;
    token.burst_last = i_burst_last;
    token.final_codeword = i_final_codeword;
    token.strobe = i_strobe;
    token.data = i_data;
    token.status = close_status_e'(i_status);
    token.corrected_bytes = i_corrected_bytes;
    token.failed_codewords = i_failed_codewords;
    token.errata_corrected = i_errata_corrected;
    token.conflict = i_conflict;
    token.header.time_stamp = i_time_stamp;
    token.header.length = i_length;
    token.header.frame_type = i_frame_type;
    token.header.frame_sequence = i_frame_sequence;
    token.header.timing = i_timing;
    token.header.frequency = i_frequency;
    token.header.power[ANTENNA_A] = i_power;
    token.header.power[ANTENNA_B] = i_power_b;
    token.header.weights = i_weights;
    token.header.sync_referenced = i_reference;
  end

  assign o_ring_full_drop_valid = ring_full_drop.valid;
  assign o_ring_full_drop_channel = ring_full_drop.channel;
  assign o_bus_error_valid = bus_error.valid;
  assign o_bus_error_channel = bus_error.channel;
  assign o_record_done_valid = record_done.valid;
  assign o_record_done_channel = record_done.channel;

  lrx_dma u_dma (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (cfg),
      .i_valid                (i_valid),
      .i_token                (token),
      .o_ready                (o_ready),
      .o_awid                 (o_awid),
      .o_awaddr               (o_awaddr),
      .o_awlen                (o_awlen),
      .o_awsize               (o_awsize),
      .o_awburst              (o_awburst),
      .o_awlock               (o_awlock),
      .o_awcache              (o_awcache),
      .o_awprot               (o_awprot),
      .o_awqos                (o_awqos),
      .o_awvalid              (o_awvalid),
      .i_awready              (i_awready),
      .o_wdata                (o_wdata),
      .o_wstrb                (o_wstrb),
      .o_wlast                (o_wlast),
      .o_wvalid               (o_wvalid),
      .i_wready               (i_wready),
      .i_bid                  (i_bid),
      .i_bresp                (i_bresp),
      .i_bvalid               (i_bvalid),
      .o_bready               (o_bready),
      .o_alloc_index          (alloc_index),
      .o_done_index           (done_index),
      .o_dma_idle             (o_dma_idle),
      .o_header_error         (o_header_error),
      .o_header_error_channel (o_header_error_channel),
      .o_header_error_index   (o_header_error_index),
      .o_header_error_sequence(o_header_error_sequence),
      .o_irq_records          (o_irq_records),
      .o_ring_full_drop       (ring_full_drop),
      .o_bus_error            (bus_error),
      .o_record_done          (record_done)
  );

  // State dump on request of the testbench
  always @(posedge i_clk) begin
    if (i_debug) begin
      $display("token valid %0d kind %0d ch %0d abort %0d asm %0d ch %0d free %0d",
               u_dma.token_valid_r, u_dma.token_r.kind, u_dma.token_r.channel, u_dma.abort_r,
               u_dma.assembly_valid_r, u_dma.assembly_channel_r, u_dma.u_buffer.free_count_r);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        $display("ch %0d mode %0d cur %0d head %0d banks %0d/%0d pending %0d/%0d ready %0d",
                 channel, u_dma.mode_r[channel], u_dma.current_bank_r[channel],
                 u_dma.head_bank_r[channel], u_dma.bank_state_r[channel][0],
                 u_dma.bank_state_r[channel][1], u_dma.pending_r[channel][0],
                 u_dma.pending_r[channel][1], u_dma.header_ready_r[channel]);
      end
      $display("issue outstanding %0d mid empty %0d final empty %0d", u_dma.u_issue.outstanding_r,
               u_dma.u_issue.mid_empty, u_dma.u_issue.final_empty);
    end
  end

endmodule
