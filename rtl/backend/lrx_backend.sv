// Back end: interference canceller and matched filter to AXI4 records
//
// The canceller passes every channel that is not a victim unchanged in the
// same cycle and watches the symbols the detector takes. The matched filter
// feeds the burst detector and the timing unit in the same cycle. From the timing unit on, units pass tagged per-channel tokens with
// valid/ready, so the symbol path absorbs the short stalls of the frame path
// while the matched filter and the timing buffer never stop.
module lrx_backend
  import lrx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Channel-filter boundary
    input logic       i_cf_valid,
    input cf_sample_t i_cf_sample,

    // Station time
    input logic [TIME_W-1:0] i_station_time,

    // Settings
    input backend_cfg_t i_cfg,

    // AXI4 write address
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

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,
    input  logic                i_bvalid,
    output logic                o_bready,

    // Events and status
    output backend_events_t o_events,
    output backend_status_t o_status
);

  // Canceller output to the matched filter
  logic          cancel_valid;
  cf_sample_t    cancel_sample;
  chan_mask_t    victim;
  logic          reference;
  chan_t         reference_channel;
  period_t       reference_period;
  chan_mask_t    frame_active;
  chan_mask_t    acquiring;

  // Matched filter output
  logic          mf_valid;
  mf_sample_t    mf_sample;

  // Burst detector
  logic          burst_start_valid;
  burst_start_t  burst_start;
  chan_event_t   burst_event;
  chan_mask_t    squelch_open;

  // Timing unit to detector
  logic          symbol_valid;
  symbol_t       symbol;
  logic          symbol_ready;

  // Detector to frame sync
  logic          decision_valid;
  decision_t     decision;
  logic          decision_ready;

  // Frame sync to payload unit
  logic          frame_valid;
  frame_token_t  frame;
  logic          frame_ready;
  chan_mask_t    frame_open;
  chan_mask_t    header_due;
  chan_event_t   release_event;

  // Payload unit and decoder
  logic          job_valid;
  rs_job_t       job;
  logic          job_ready;
  logic          result_valid;
  rs_result_t    result;
  logic          result_ready;

  // AXI handshakes before the reset gate
  logic          dma_awvalid;
  logic          dma_wvalid;
  logic          dma_bready;

  // Payload unit to DMA
  logic          record_valid;
  record_token_t record;
  logic          record_ready;

  lrx_canceller u_canceller (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_cfg.enable),
      .i_cancel_enable    (i_cfg.cancel_enable),
      .i_cancel_source    (i_cfg.cancel_source),
      .i_step_fast        (i_cfg.cancel_fast),
      .i_step_slow        (i_cfg.cancel_slow),
      .i_phase_increment  (i_cfg.phase_increment),
      .i_retune           (i_cfg.retune),
      .i_valid            (i_cf_valid),
      .i_sample           (i_cf_sample),
      .o_valid            (cancel_valid),
      .o_sample           (cancel_sample),
      .i_symbol_valid     (symbol_valid && symbol_ready),
      .i_symbol           (symbol),
      .i_acquiring        (acquiring),
      .i_frame_active     (frame_active),
      .i_reference_channel(reference_channel),
      .i_reference_period (reference_period),
      .o_reference        (reference),
      .o_victim           (victim),
      .o_saturation       (o_events.cancel_saturation)
  );

  lrx_matched_filter u_matched_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_cfg.enable),
      .i_valid (cancel_valid),
      .i_sample(cancel_sample),
      .o_valid (mf_valid),
      .o_sample(mf_sample)
  );

  lrx_burst_detect u_burst_detect (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_cfg.enable),
      .i_antenna_enable   (i_cfg.antenna_enable),
      .i_ramp_delta       (i_cfg.ramp_delta),
      .i_squelch_open     (i_cfg.squelch_open),
      .i_squelch_close    (i_cfg.squelch_close),
      .i_squelch_hang     (i_cfg.squelch_hang),
      .i_bridge_time      (i_cfg.bridge_time),
      .i_noise_shift      (i_cfg.noise_shift),
      .i_valid            (mf_valid),
      .i_sample           (mf_sample),
      .i_frame_open       (frame_open),
      .i_header_due       (header_due),
      .i_release          (release_event),
      .o_burst_start_valid(burst_start_valid),
      .o_burst_start      (burst_start),
      .o_burst_event      (burst_event),
      .o_squelch_open     (squelch_open)
  );

  lrx_timing u_timing (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_cfg.enable),
      .i_valid            (mf_valid),
      .i_sample           (mf_sample),
      .i_burst_start_valid(burst_start_valid),
      .i_burst_start      (burst_start),
      .i_squelch_open     (squelch_open),
      .o_acquiring        (acquiring),
      .o_valid            (symbol_valid),
      .o_symbol           (symbol),
      .i_ready            (symbol_ready)
  );

  lrx_detector u_detector (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_cfg.enable),
      .i_valid   (symbol_valid),
      .i_symbol  (symbol),
      .o_ready   (symbol_ready),
      .o_valid   (decision_valid),
      .o_decision(decision),
      .i_ready   (decision_ready)
  );

  lrx_frame_sync u_frame_sync (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (i_cfg.enable),
      .i_sync_threshold    (i_cfg.sync_threshold),
      .i_search_length     (i_cfg.search_length),
      .i_valid             (decision_valid),
      .i_decision          (decision),
      .o_ready             (decision_ready),
      .i_mf_valid          (mf_valid),
      .i_mf_period         (mf_sample.period),
      .i_station_time      (i_station_time),
      .i_victim            (victim),
      .o_reference_channel (reference_channel),
      .o_reference_period  (reference_period),
      .i_reference         (reference),
      .o_frame_active      (frame_active),
      .o_valid             (frame_valid),
      .o_token             (frame),
      .i_ready             (frame_ready),
      .o_frame_open        (frame_open),
      .o_header_due        (header_due),
      .o_release           (release_event),
      .o_sync_lock         (o_events.sync_lock),
      .o_crc_failure       (o_events.crc_failure),
      .o_candidate_overflow(o_events.candidate_overflow),
      .o_aborted_frame     (o_events.aborted_frame)
  );

  lrx_payload u_payload (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_valid      (frame_valid),
      .i_frame            (frame),
      .o_frame_ready      (frame_ready),
      .o_job_valid        (job_valid),
      .o_job              (job),
      .i_job_ready        (job_ready),
      .i_result_valid     (result_valid),
      .i_result           (result),
      .o_result_ready     (result_ready),
      .o_record_valid     (record_valid),
      .o_record           (record),
      .i_record_ready     (record_ready),
      .o_overrun          (o_events.overrun),
      .o_failed_codeword  (o_events.failed_codeword),
      .o_errata_codeword  (o_events.errata_codeword),
      .o_conflict         (o_events.conflict),
      .i_erasure_enable   (i_cfg.erasure_enable),
      .i_erasure_threshold(i_cfg.erasure_threshold),
      .i_erasure_max      (i_cfg.erasure_max)
  );

  lrx_rs_decoder u_rs_decoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .o_job_ready   (job_ready),
      .o_result_valid(result_valid),
      .o_result      (result),
      .i_result_ready(result_ready)
  );

  lrx_dma u_dma (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (i_cfg),
      .i_valid                (record_valid),
      .i_token                (record),
      .o_ready                (record_ready),
      .o_awid                 (o_awid),
      .o_awaddr               (o_awaddr),
      .o_awlen                (o_awlen),
      .o_awsize               (o_awsize),
      .o_awburst              (o_awburst),
      .o_awlock               (o_awlock),
      .o_awcache              (o_awcache),
      .o_awprot               (o_awprot),
      .o_awqos                (o_awqos),
      .o_awvalid              (dma_awvalid),
      .i_awready              (i_awready),
      .o_wdata                (o_wdata),
      .o_wstrb                (o_wstrb),
      .o_wlast                (o_wlast),
      .o_wvalid               (dma_wvalid),
      .i_wready               (i_wready),
      .i_bid                  (i_bid),
      .i_bresp                (i_bresp),
      .i_bvalid               (i_bvalid),
      .o_bready               (dma_bready),
      .o_alloc_index          (o_status.alloc_index),
      .o_done_index           (o_status.done_index),
      .o_dma_idle             (o_status.dma_idle),
      .o_header_error         (o_status.header_error),
      .o_header_error_channel (o_status.header_error_channel),
      .o_header_error_index   (o_status.header_error_index),
      .o_header_error_sequence(o_status.header_error_sequence),
      .o_irq_records          (o_status.irq_records),
      .o_ring_full_drop       (o_events.ring_full_drop),
      .o_bus_error            (o_events.bus_error),
      .o_record_done          (o_events.record_done)
  );

  assign o_events.burst_start = burst_event;

  // The reset is synchronous, so the DMA registers still hold their old state in
  // the first cycle of a reset. Gating the handshakes keeps every AXI valid and
  // BREADY low from that cycle on, and anything the DMA sees then is reset anyway.
  assign o_awvalid = dma_awvalid && i_rst_n;
  assign o_wvalid = dma_wvalid && i_rst_n;
  assign o_bready = dma_bready && i_rst_n;

`ifndef SYNTHESIS
  // Every handshake holds its payload while it waits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    symbol_valid && !symbol_ready |=> symbol_valid && $stable(
      symbol
  ))
  else $error("symbol token changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decision_valid && !decision_ready |=> decision_valid && $stable(
      decision
  ))
  else $error("decision token changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_valid && !frame_ready |=> frame_valid && $stable(
      frame
  ))
  else $error("frame token changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("decoder job changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid && !result_ready |=> result_valid && $stable(
      result
  ))
  else $error("decoder result changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    record_valid && !record_ready |=> record_valid && $stable(
      record
  ))
  else $error("record token changed while stalled");

  // Every burst has an antenna, and only a pair of antennas takes a shift
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_start_valid |-> burst_start.weights.mask != '0)
  else $error("burst start with no antenna in its mask");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_start_valid && burst_start.weights.shift != '0 |-> burst_start.weights.mask == '1)
  else $error("burst start shifts a single antenna");

  // The matched filter output is never closer than the boundary spacing
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mf_valid |=> !mf_valid)
  else $error("matched filter outputs in consecutive cycles");

  // Frames aborted by a burst start
  // Only a burst start fired while the channel's frame was open may close the
  // frame. We match the burst start decision to its event by period, because
  // the next burst start of the channel can fire before that decision reaches
  // the frame sync. Symbol 0 lies 13 to 16 periods before its burst start.
  localparam int START_LEAD = 16;
  localparam int START_SLOTS = 2;

  chan_mask_t                   frame_open_r;
  chan_mask_t                   enable_r;
  period_t    [START_SLOTS-1:0] start_period_r   [NUM_CHANNELS];
  logic       [START_SLOTS-1:0] start_seen_r     [NUM_CHANNELS];
  logic       [START_SLOTS-1:0] start_in_frame_r [NUM_CHANNELS];
  chan_mask_t                   cause_found_r;
  chan_mask_t                   cause_in_frame_r;
  logic                         start_decision;
  logic       [START_SLOTS-1:0] start_match;
  chan_t                        abort_channel;
  logic                         abort_on_start;

  assign start_decision = decision_valid && decision_ready && decision.burst_start;

  for (genvar slot = 0; slot < START_SLOTS; slot++) begin : gen_start_match
    assign start_match[slot] = start_seen_r[decision.channel][slot] &&
        PERIOD_W'(start_period_r[decision.channel][slot] - decision.period) <=
        PERIOD_W'(START_LEAD);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r     <= '0;
      enable_r         <= '0;
      start_seen_r     <= '{default: '0};
      start_in_frame_r <= '{default: '0};
      cause_found_r    <= '0;
      cause_in_frame_r <= '0;
    end else begin
      frame_open_r <= frame_open;
      enable_r     <= i_cfg.enable;

      // The detector saw frame_open a cycle before its event
      if (burst_start_valid) begin
        start_period_r[burst_start.channel] <= {
          start_period_r[burst_start.channel][0], burst_start.period
        };
        start_seen_r[burst_start.channel] <= {start_seen_r[burst_start.channel][0], 1'b1};
        start_in_frame_r[burst_start.channel] <= {
          start_in_frame_r[burst_start.channel][0], frame_open_r[burst_start.channel]
        };
      end

      if (start_decision) begin
        cause_found_r[decision.channel] <= |start_match;
        cause_in_frame_r[decision.channel] <=
            start_match[0] ? start_in_frame_r[decision.channel][0] :
            start_match[1] && start_in_frame_r[decision.channel][1];
      end
    end
  end

  // A disable closes the frame a cycle after the enable falls and leaves the
  // abort pending, so its pulse never comes with the fall of frame_open
  assign abort_channel = o_events.aborted_frame.channel;
  assign abort_on_start = o_events.aborted_frame.valid && frame_open_r[abort_channel] &&
      !frame_open[abort_channel] && enable_r[abort_channel];

  abort_start_in_frame_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abort_on_start |-> cause_found_r[abort_channel] && cause_in_frame_r[abort_channel])
  else
    $error(
        "frame on channel %0d closed by a burst start that fired with the frame closed",
        abort_channel
    );

  // Samples of one channel
  // The burst detector takes a sample's life-cycle decisions on the frame
  // sync's state after the symbols of the channel's earlier samples, which
  // needs the channel's samples at least CHANNEL_SPACING cycles apart.
  localparam int CHANNEL_SPACING = 160;
  localparam int SPACING_COUNT_W = $clog2(CHANNEL_SPACING + 1);

  logic [SPACING_COUNT_W-1:0] since_sample_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_sample_r <= '{default: SPACING_COUNT_W'(CHANNEL_SPACING)};
    end else begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        if (i_cf_valid && i_cf_sample.channel == chan_t'(index)) begin
          since_sample_r[index] <= SPACING_COUNT_W'(1);
        end else if (since_sample_r[index] != SPACING_COUNT_W'(CHANNEL_SPACING)) begin
          since_sample_r[index] <= since_sample_r[index] + 1'b1;
        end
      end
    end
  end

  channel_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cf_valid |-> since_sample_r[i_cf_sample.channel] == SPACING_COUNT_W'(CHANNEL_SPACING))
  else $error("channel %0d samples closer than %0d cycles", i_cf_sample.channel, CHANNEL_SPACING);

  // Cover points of the test plan
  localparam int unsigned SYMBOL_SPACING = 5;

  logic  [2:0] symbol_since_r;
  chan_t       symbol_channel_r;

  // The timing unit starts a symbol at most every five cycles, so a channel's
  // tokens are closest when two of them leave at exactly that spacing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      symbol_since_r <= '1;
    end else if (symbol_valid && symbol_ready) begin
      symbol_since_r <= 3'd1;
    end else if (symbol_since_r != '1) begin
      symbol_since_r <= symbol_since_r + 3'd1;
    end
    if (symbol_valid && symbol_ready) begin
      symbol_channel_r <= symbol.channel;
    end
  end

  cover_same_channel_symbols :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    symbol_valid && symbol_ready && symbol_since_r <= 3'(SYMBOL_SPACING)
      && symbol.channel == symbol_channel_r);


  cover_burst_start_in_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_start_valid && frame_open[burst_start.channel]);

  cover_sync_referenced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_valid && frame_ready && frame.kind == FRAME_OPEN && frame.header.sync_referenced);

  cover_frame_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_valid && frame_ready && frame.kind == FRAME_ABORT);

  cover_decoder_corrects_three :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid && result_ready && !result.failed && result.count == CORRECTION_COUNT_W'(3));

  cover_decoder_fails :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    result_valid && result_ready && result.failed);

  cover_overrun_close :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    record_valid && record_ready && record.kind == RECORD_CLOSE
      && record.status == STATUS_OVERRUN);

  cover_record_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record_valid && !record_ready);

  cover_ring_full_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_events.ring_full_drop.valid);

  cover_error_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && o_bready && i_bresp[1]);

  cover_address_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid && !i_awready);
`endif

endmodule
