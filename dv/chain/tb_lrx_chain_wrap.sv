// Symbol path of the back end with flat ports for the C++ chain testbench
module tb_lrx_chain_wrap
  import lrx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic [NUM_CHANNELS-1:0] i_enable,
    input logic [NUM_CHANNELS-1:0] i_antenna_enable_a,
    input logic [NUM_CHANNELS-1:0] i_antenna_enable_b,
    input logic [     POWER_W-1:0] i_ramp_delta,
    input logic [     POWER_W-1:0] i_squelch_open,
    input logic [     POWER_W-1:0] i_squelch_close,
    input logic [            15:0] i_squelch_hang,
    input logic [            15:0] i_bridge_time,
    input logic [             3:0] i_noise_shift,

    // Channel-filter boundary, lane 0 antenna A and lane 1 antenna B
    input logic                        i_cf_valid,
    input logic        [   CHAN_W-1:0] i_cf_channel,
    input logic        [ PERIOD_W-1:0] i_cf_period,
    input logic        [    EXP_W-1:0] i_cf_exponent[NUM_ANTENNAS],
    input logic signed [CF_MANT_W-1:0] i_cf_i       [NUM_ANTENNAS],
    input logic signed [CF_MANT_W-1:0] i_cf_q       [NUM_ANTENNAS],

    // Frame sync side of the burst detector, driven by the test
    input logic [NUM_CHANNELS-1:0] i_frame_open,
    input logic                    i_release_valid,
    input logic [      CHAN_W-1:0] i_release_channel,

    // Decisions
    output logic                       o_decision_valid,
    input  logic                       i_decision_ready,
    output logic        [  CHAN_W-1:0] o_decision_channel,
    output logic                       o_decision_burst_start,
    output logic        [PERIOD_W-1:0] o_decision_period,
    output logic        [         2:0] o_decision_bits,
    output logic signed [ ANGLE_W-1:0] o_decision_diff_phase,
    output logic signed [ ANGLE_W-1:0] o_decision_frequency,
    output logic        [TIMING_W-1:0] o_decision_timing,
    output logic        [ POWER_W-1:0] o_decision_power      [NUM_ANTENNAS],
    output weights_t                   o_decision_weights,

    // Matched filter output, observed
    output logic                        o_mf_valid,
    output logic        [   CHAN_W-1:0] o_mf_channel,
    output logic        [ PERIOD_W-1:0] o_mf_period,
    output logic        [    EXP_W-1:0] o_mf_exponent[NUM_ANTENNAS],
    output logic signed [MF_MANT_W-1:0] o_mf_i       [NUM_ANTENNAS],
    output logic signed [MF_MANT_W-1:0] o_mf_q       [NUM_ANTENNAS],

    // Burst starts, observed
    output logic                        o_burst_valid,
    output logic     [      CHAN_W-1:0] o_burst_channel,
    output logic     [    PERIOD_W-1:0] o_burst_period,
    output weights_t                    o_burst_weights,
    output logic     [NUM_CHANNELS-1:0] o_squelch_open,

    // Symbols between the timing unit and the detector, observed
    output logic                       o_symbol_valid,
    output logic                       o_symbol_ready,
    output logic        [  CHAN_W-1:0] o_symbol_channel,
    output logic                       o_symbol_burst_start,
    output logic        [PERIOD_W-1:0] o_symbol_period,
    output logic        [   EXP_W-1:0] o_symbol_exponent   [NUM_ANTENNAS],
    output logic signed [   SYM_W-1:0] o_symbol_i          [NUM_ANTENNAS],
    output logic signed [   SYM_W-1:0] o_symbol_q          [NUM_ANTENNAS],
    output logic        [TIMING_W-1:0] o_symbol_timing,
    output logic        [ POWER_W-1:0] o_symbol_power      [NUM_ANTENNAS],
    output weights_t                   o_symbol_weights
);

  cf_sample_t                      cf_sample;
  mf_sample_t                      mf_sample;
  logic                            mf_valid;
  logic                            burst_start_valid;
  burst_start_t                    burst_start;
  chan_event_t                     burst_event;
  chan_mask_t                      squelch_open;
  chan_event_t                     release_event;
  logic                            symbol_valid;
  symbol_t                         symbol;
  logic                            symbol_ready;
  decision_t                       decision;
  chan_mask_t   [NUM_ANTENNAS-1:0] antenna_enable;

  // Boundary sample
  assign cf_sample.channel = i_cf_channel;
  assign cf_sample.period  = i_cf_period;

  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      cf_sample.lane[a].exponent = i_cf_exponent[a];
      cf_sample.lane[a].i        = i_cf_i[a];
      cf_sample.lane[a].q        = i_cf_q[a];
    end
  end

  // Effective antenna enables, as the register block forms them
  assign antenna_enable[ANTENNA_A] = i_enable & i_antenna_enable_a;
  assign antenna_enable[ANTENNA_B] = i_enable & i_antenna_enable_b;

  assign release_event.valid = i_release_valid;
  assign release_event.channel = i_release_channel;

  // Units, connected as in lrx_backend
  lrx_matched_filter u_matched_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_valid (i_cf_valid),
      .i_sample(cf_sample),
      .o_valid (mf_valid),
      .o_sample(mf_sample)
  );

  lrx_burst_detect u_burst_detect (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_antenna_enable   (antenna_enable),
      .i_ramp_delta       (i_ramp_delta),
      .i_squelch_open     (i_squelch_open),
      .i_squelch_close    (i_squelch_close),
      .i_squelch_hang     (i_squelch_hang),
      .i_bridge_time      (i_bridge_time),
      .i_noise_shift      (i_noise_shift),
      .i_valid            (mf_valid),
      .i_sample           (mf_sample),
      .i_frame_open       (i_frame_open),
      .i_header_due       ('0),
      .i_release          (release_event),
      .o_burst_start_valid(burst_start_valid),
      .o_burst_start      (burst_start),
      .o_burst_event      (burst_event),
      .o_squelch_open     (squelch_open)
  );

  lrx_timing u_timing (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_valid            (mf_valid),
      .i_sample           (mf_sample),
      .i_burst_start_valid(burst_start_valid),
      .i_burst_start      (burst_start),
      .i_squelch_open     (squelch_open),
      .o_acquiring        (),
      .o_valid            (symbol_valid),
      .o_symbol           (symbol),
      .i_ready            (symbol_ready)
  );

  lrx_detector u_detector (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_enable),
      .i_valid   (symbol_valid),
      .i_symbol  (symbol),
      .o_ready   (symbol_ready),
      .o_valid   (o_decision_valid),
      .o_decision(decision),
      .i_ready   (i_decision_ready)
  );

  // Decision fields
  assign o_decision_channel = decision.channel;
  assign o_decision_burst_start = decision.burst_start;
  assign o_decision_period = decision.period;
  assign o_decision_bits = decision.bits;
  assign o_decision_diff_phase = decision.diff_phase;
  assign o_decision_frequency = decision.frequency;
  assign o_decision_timing = decision.timing;
  assign o_decision_weights = decision.weights;

  // Observed internals
  assign o_mf_valid = mf_valid;
  assign o_mf_channel = mf_sample.channel;
  assign o_mf_period = mf_sample.period;

  assign o_burst_valid = burst_start_valid;
  assign o_burst_channel = burst_start.channel;
  assign o_burst_period = burst_start.period;
  assign o_burst_weights = burst_start.weights;
  assign o_squelch_open = squelch_open;

  assign o_symbol_valid = symbol_valid;
  assign o_symbol_ready = symbol_ready;
  assign o_symbol_channel = symbol.channel;
  assign o_symbol_burst_start = symbol.burst_start;
  assign o_symbol_period = symbol.period;
  assign o_symbol_timing = symbol.timing;
  assign o_symbol_weights = symbol.weights;

  // Lanes of the matched filter output, the symbol and the decision
  always_comb begin
    for (int a = 0; a < NUM_ANTENNAS; a++) begin
      o_mf_exponent[a]     = mf_sample.lane[a].exponent;
      o_mf_i[a]            = mf_sample.lane[a].i;
      o_mf_q[a]            = mf_sample.lane[a].q;
      o_symbol_exponent[a] = symbol.lane[a].exponent;
      o_symbol_i[a]        = symbol.lane[a].i;
      o_symbol_q[a]        = symbol.lane[a].q;
      o_symbol_power[a]    = symbol.power[a];
      o_decision_power[a]  = decision.power[a];
    end
  end

`ifndef SYNTHESIS
  // The same handshake rules as in lrx_backend
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    symbol_valid && !symbol_ready |=> symbol_valid && $stable(
      symbol
  ))
  else $error("symbol token changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_decision_valid && !i_decision_ready |=> o_decision_valid && $stable(
      decision
  ))
  else $error("decision token changed while stalled");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) mf_valid |=> !mf_valid)
  else $error("matched filter outputs in consecutive cycles");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    burst_event.valid == burst_start_valid &&
    (!burst_start_valid || burst_event.channel == burst_start.channel))
  else $error("burst event and burst start disagree");
`endif

endmodule
