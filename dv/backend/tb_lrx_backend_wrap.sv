// Flat-port wrapper of lrx_backend for the C++ back-end testbench
module tb_lrx_backend_wrap
  import lrx_pkg::*;
#(
    parameter int EVENT_COUNT = 13
) (
    input logic i_clk,
    input logic i_rst_n,

    // Channel-filter boundary, antennas A and B
    input logic                        i_cf_valid,
    input logic        [   CHAN_W-1:0] i_cf_channel,
    input logic        [ PERIOD_W-1:0] i_cf_period,
    input logic        [    EXP_W-1:0] i_cf_a_exponent,
    input logic signed [CF_MANT_W-1:0] i_cf_a_i,
    input logic signed [CF_MANT_W-1:0] i_cf_a_q,
    input logic        [    EXP_W-1:0] i_cf_b_exponent,
    input logic signed [CF_MANT_W-1:0] i_cf_b_i,
    input logic signed [CF_MANT_W-1:0] i_cf_b_q,

    input logic [TIME_W-1:0] i_station_time,

    // Configuration
    input logic [   NUM_CHANNELS-1:0] i_enable,
    input logic [   NUM_CHANNELS-1:0] i_antenna_enable_a,
    input logic [   NUM_CHANNELS-1:0] i_antenna_enable_b,
    input logic [        POWER_W-1:0] i_ramp_delta,
    input logic [        POWER_W-1:0] i_squelch_open,
    input logic [        POWER_W-1:0] i_squelch_close,
    input logic [               15:0] i_squelch_hang,
    input logic [               15:0] i_bridge_time,
    input logic [                3:0] i_noise_shift,
    input logic [     SYNC_MAG_W-1:0] i_sync_threshold,
    input logic [   SEARCH_LEN_W-1:0] i_search_length,
    input logic                       i_erasure_enable,
    input logic [          REL_W-1:0] i_erasure_threshold,
    input logic [ERASURE_COUNT_W-1:0] i_erasure_max,
    input logic                       i_dma_enable,
    input logic [     AXI_ADDR_W-1:0] i_ring_base         [NUM_CHANNELS],
    input logic [    RING_LOG2_W-1:0] i_ring_log2_slots   [NUM_CHANNELS],
    input logic [   RING_INDEX_W-1:0] i_free_index        [NUM_CHANNELS],
    input logic [                7:0] i_irq_count,
    input logic [               23:0] i_irq_timeout,
    input logic                       i_header_error_clear,
    input logic [   NUM_CHANNELS-1:0] i_ring_reset,
    input logic [   NUM_CHANNELS-1:0] i_cancel_enable,
    input logic [         CHAN_W-1:0] i_cancel_source     [NUM_CHANNELS],
    input logic [  CANCEL_STEP_W-1:0] i_cancel_fast,
    input logic [  CANCEL_STEP_W-1:0] i_cancel_slow,
    input logic [        PHASE_W-1:0] i_phase_increment   [NUM_CHANNELS],
    input logic [   NUM_CHANNELS-1:0] i_retune,

    // AXI4 write master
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

    // Events, one valid and channel each
    output logic [EVENT_COUNT-1:0] o_event_valid,
    output logic [     CHAN_W-1:0] o_event_channel[EVENT_COUNT],

    // Status
    output logic [RING_INDEX_W-1:0] o_alloc_index          [NUM_CHANNELS],
    output logic [RING_INDEX_W-1:0] o_done_index           [NUM_CHANNELS],
    output logic                    o_dma_idle,
    output logic                    o_header_error,
    output logic [      CHAN_W-1:0] o_header_error_channel,
    output logic [RING_INDEX_W-1:0] o_header_error_index,
    output logic [RECORD_SEQ_W-1:0] o_header_error_sequence,
    output logic                    o_irq_records,

    // Internal streams, for the harness's reports only
    output logic              o_symbol_taken,
    output logic              o_symbol_stalled,
    output logic [CHAN_W-1:0] o_symbol_channel,
    output logic              o_record_stalled
);

  // Event slots in o_event_valid and o_event_channel
  localparam int EV_SYNC_LOCK = 0;
  localparam int EV_BURST_START = 1;
  localparam int EV_RECORD_DONE = 2;
  localparam int EV_BUS_ERROR = 3;
  localparam int EV_FAILED_CODEWORD = 4;
  localparam int EV_ABORTED_FRAME = 5;
  localparam int EV_OVERRUN = 6;
  localparam int EV_RING_FULL_DROP = 7;
  localparam int EV_CANDIDATE_OVERFLOW = 8;
  localparam int EV_CRC_FAILURE = 9;
  localparam int EV_ERRATA_CODEWORD = 10;
  localparam int EV_CONFLICT = 11;
  localparam int EV_CANCEL_SATURATION = 12;

  cf_sample_t      cf_sample;
  backend_cfg_t    cfg;
  backend_events_t events;
  backend_status_t status;
  chan_event_t     event_list[EVENT_COUNT];

  // Boundary sample
  assign cf_sample.channel                  = i_cf_channel;
  assign cf_sample.period                   = i_cf_period;
  assign cf_sample.lane[ANTENNA_A].exponent = i_cf_a_exponent;
  assign cf_sample.lane[ANTENNA_A].i        = i_cf_a_i;
  assign cf_sample.lane[ANTENNA_A].q        = i_cf_a_q;
  assign cf_sample.lane[ANTENNA_B].exponent = i_cf_b_exponent;
  assign cf_sample.lane[ANTENNA_B].i        = i_cf_b_i;
  assign cf_sample.lane[ANTENNA_B].q        = i_cf_b_q;

  // Configuration. The register block hands the back end the effective antenna
  // enables, so we do the same here.
  always_comb begin
    cfg.enable                    = i_enable;
    cfg.antenna_enable[ANTENNA_A] = i_enable & i_antenna_enable_a;
    cfg.antenna_enable[ANTENNA_B] = i_enable & i_antenna_enable_b;
    cfg.ramp_delta                = i_ramp_delta;
    cfg.squelch_open              = i_squelch_open;
    cfg.squelch_close             = i_squelch_close;
    cfg.squelch_hang              = i_squelch_hang;
    cfg.bridge_time               = i_bridge_time;
    cfg.noise_shift               = i_noise_shift;
    cfg.sync_threshold            = i_sync_threshold;
    cfg.search_length             = i_search_length;
    cfg.erasure_enable            = i_erasure_enable;
    cfg.erasure_threshold         = i_erasure_threshold;
    cfg.erasure_max               = i_erasure_max;
    cfg.dma_enable                = i_dma_enable;
    cfg.irq_count                 = i_irq_count;
    cfg.irq_timeout               = i_irq_timeout;
    cfg.header_error_clear        = i_header_error_clear;
    cfg.ring_reset                = i_ring_reset;
    cfg.cancel_enable             = i_cancel_enable;
    cfg.cancel_fast               = i_cancel_fast;
    cfg.cancel_slow               = i_cancel_slow;
    cfg.retune                    = i_retune;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cfg.ring_base[c]       = i_ring_base[c];
      cfg.ring_log2_slots[c] = i_ring_log2_slots[c];
      cfg.free_index[c]      = i_free_index[c];
      cfg.cancel_source[c]   = i_cancel_source[c];
      cfg.phase_increment[c] = i_phase_increment[c];
    end
  end

  lrx_backend u_backend (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cf_valid    (i_cf_valid),
      .i_cf_sample   (cf_sample),
      .i_station_time(i_station_time),
      .i_cfg         (cfg),
      .o_awid        (o_awid),
      .o_awaddr      (o_awaddr),
      .o_awlen       (o_awlen),
      .o_awsize      (o_awsize),
      .o_awburst     (o_awburst),
      .o_awlock      (o_awlock),
      .o_awcache     (o_awcache),
      .o_awprot      (o_awprot),
      .o_awqos       (o_awqos),
      .o_awvalid     (o_awvalid),
      .i_awready     (i_awready),
      .o_wdata       (o_wdata),
      .o_wstrb       (o_wstrb),
      .o_wlast       (o_wlast),
      .o_wvalid      (o_wvalid),
      .i_wready      (i_wready),
      .i_bid         (i_bid),
      .i_bresp       (i_bresp),
      .i_bvalid      (i_bvalid),
      .o_bready      (o_bready),
      .o_events      (events),
      .o_status      (status)
  );

  // Events
  assign event_list[EV_SYNC_LOCK]          = events.sync_lock;
  assign event_list[EV_BURST_START]        = events.burst_start;
  assign event_list[EV_RECORD_DONE]        = events.record_done;
  assign event_list[EV_BUS_ERROR]          = events.bus_error;
  assign event_list[EV_FAILED_CODEWORD]    = events.failed_codeword;
  assign event_list[EV_ABORTED_FRAME]      = events.aborted_frame;
  assign event_list[EV_OVERRUN]            = events.overrun;
  assign event_list[EV_RING_FULL_DROP]     = events.ring_full_drop;
  assign event_list[EV_CANDIDATE_OVERFLOW] = events.candidate_overflow;
  assign event_list[EV_CRC_FAILURE]        = events.crc_failure;
  assign event_list[EV_ERRATA_CODEWORD]    = events.errata_codeword;
  assign event_list[EV_CONFLICT]           = events.conflict;
  assign event_list[EV_CANCEL_SATURATION]  = events.cancel_saturation;

  always_comb begin
    for (int e = 0; e < EVENT_COUNT; e++) begin
      o_event_valid[e]   = event_list[e].valid;
      o_event_channel[e] = event_list[e].channel;
    end
  end

  // Status
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_alloc_index[c] = status.alloc_index[c];
      o_done_index[c]  = status.done_index[c];
    end
  end

  assign o_dma_idle              = status.dma_idle;
  assign o_header_error          = status.header_error;
  assign o_header_error_channel  = status.header_error_channel;
  assign o_header_error_index    = status.header_error_index;
  assign o_header_error_sequence = status.header_error_sequence;
  assign o_irq_records           = status.irq_records;

  // The symbol and record streams inside the back end, by the names its cover properties use
  assign o_symbol_taken          = u_backend.symbol_valid && u_backend.symbol_ready;
  assign o_symbol_stalled        = u_backend.symbol_valid && !u_backend.symbol_ready;
  assign o_symbol_channel        = u_backend.symbol.channel;
  assign o_record_stalled        = u_backend.record_valid && !u_backend.record_ready;

`ifndef SYNTHESIS
  // Our own driver keeps the boundary contract
  logic [5:0] since_valid_r;
  logic       seen_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_valid_r <= '0;
      seen_valid_r  <= 1'b0;
    end else if (i_cf_valid) begin
      since_valid_r <= 6'd1;
      seen_valid_r  <= 1'b1;
    end else if (since_valid_r != 6'd63) begin
      since_valid_r <= since_valid_r + 6'd1;
    end
  end

  a_boundary_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cf_valid && seen_valid_r |-> since_valid_r >= 6'(BOUNDARY_MIN_SPACING));

  // AXI master rules seen at the ports
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ));

  a_aw_constants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> o_awid == '0 && o_awsize == 3'd4 && o_awburst == 2'b01 && !o_awlock
        && o_awcache == 4'b0011 && o_awprot == '0 && o_awqos == '0
        && o_awlen <= 8'(AXI_MAX_BEATS - 1));

  a_bready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bready);

  a_no_unknown :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_awvalid, o_wvalid, o_bready, o_event_valid, o_dma_idle}
  ));
`endif

endmodule
