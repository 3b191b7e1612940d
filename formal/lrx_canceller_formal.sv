// Bypass and isolation proof of lrx_canceller. The harness drives the unit
// from free inputs within the channel-filter boundary's rules and checks it
// with lrx_canceller_check on one watched word of the delay line.
module lrx_canceller_formal
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input chan_mask_t                                   i_enable,
    input chan_mask_t                                   i_cancel_enable,
    input logic         [NUM_CHANNELS-1:0][ CHAN_W-1:0] i_cancel_source,
    input cancel_step_t                                 i_step_fast,
    input cancel_step_t                                 i_step_slow,
    input logic         [NUM_CHANNELS-1:0][PHASE_W-1:0] i_phase_increment,
    input chan_mask_t                                   i_retune,
    input logic                                         i_valid,
    input cf_sample_t                                   i_sample,
    input logic                                         i_symbol_valid,
    input symbol_t                                      i_symbol,
    input chan_mask_t                                   i_acquiring,
    input chan_mask_t                                   i_frame_active,
    input chan_t                                        i_reference_channel,
    input period_t                                      i_reference_period
);

  localparam int SPACING_W = $clog2(BOUNDARY_MIN_SPACING);

  // While any channel is a victim, the boundary keeps a channel's samples 640
  // cycles apart. We allow 45, one compute's length, so that a bounded run
  // sees two computes of one victim. A closer sample would meet its own
  // victim's last tap writes, which the design never has to handle.
  localparam int CHANNEL_SPACING = 45;
  localparam int SINCE_W = $clog2(CHANNEL_SPACING + 1);
  localparam logic [SINCE_W-1:0] SINCE_MAX = SINCE_W'(CHANNEL_SPACING);

  // Samples at least BOUNDARY_MIN_SPACING cycles apart
  logic [SPACING_W-1:0] quiet_r;
  logic [SINCE_W-1:0] since_r[NUM_CHANNELS];
  chan_mask_t victim;
  logic valid;

  assign valid = i_valid && quiet_r == '0
                 && (victim == '0 || since_r[i_sample.channel] == SINCE_MAX);

  always_ff @(posedge i_clk) begin
    if (valid) begin
      quiet_r <= SPACING_W'(BOUNDARY_MIN_SPACING - 1);
    end else if (quiet_r != '0) begin
      quiet_r <= quiet_r - 1'b1;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!i_rst_n) begin
        since_r[channel] <= SINCE_MAX;
      end else if (valid && i_sample.channel == chan_t'(channel)) begin
        since_r[channel] <= SINCE_W'(1);
      end else if (since_r[channel] != SINCE_MAX) begin
        since_r[channel] <= since_r[channel] + 1'b1;
      end
    end
  end

  // A channel's samples carry consecutive periods since its enable
  logic [NUM_CHANNELS-1:0] seen_r;
  period_t last_period_r[NUM_CHANNELS];
  cf_sample_t sample;

  always_comb begin
    sample = i_sample;
    if (seen_r[i_sample.channel]) begin
      sample.period = last_period_r[i_sample.channel] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!i_rst_n || !i_enable[channel]) begin
        seen_r[channel] <= 1'b0;
      end else if (valid && sample.channel == chan_t'(channel)) begin
        seen_r[channel] <= 1'b1;
        last_period_r[channel] <= sample.period;
      end
    end
  end

  logic out_valid;
  cf_sample_t out_sample;
  logic reference;
  chan_event_t saturation;

  lrx_canceller u_can (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_cancel_enable    (i_cancel_enable),
      .i_cancel_source    (i_cancel_source),
      .i_step_fast        (i_step_fast),
      .i_step_slow        (i_step_slow),
      .i_phase_increment  (i_phase_increment),
      .i_retune           (i_retune),
      .i_valid            (valid),
      .i_sample           (sample),
      .o_valid            (out_valid),
      .o_sample           (out_sample),
      .i_symbol_valid     (i_symbol_valid),
      .i_symbol           (i_symbol),
      .i_acquiring        (i_acquiring),
      .i_frame_active     (i_frame_active),
      .i_reference_channel(i_reference_channel),
      .i_reference_period (i_reference_period),
      .o_reference        (reference),
      .o_victim           (victim),
      .o_saturation       (saturation)
  );

  lrx_canceller_check #(
      .WATCHED(1'b1)
  ) u_check (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_enable             (i_enable),
      .i_cancel_enable      (i_cancel_enable),
      .i_cancel_source      (i_cancel_source),
      .i_valid              (valid),
      .i_sample             (sample),
      .o_valid              (out_valid),
      .o_sample             (out_sample),
      .o_victim             (victim),
      .i_delay_write        (u_can.u_delay.i_wr_en),
      .i_delay_write_address(u_can.u_delay.i_wr_addr),
      .i_delay_read         (u_can.u_delay.i_rd_en),
      .i_delay_read_address (u_can.u_delay.i_rd_addr),
      .i_ring_read          (u_can.u_ring.u_entries.i_rd_en),
      .i_ring_read_address  (u_can.u_ring.u_entries.i_rd_addr),
      .i_tap_read           (u_can.u_taps.u_ram.i_rd_en),
      .i_tap_read_address   (u_can.u_taps.u_ram.i_rd_addr),
      .i_tap_write          (u_can.u_taps.u_ram.i_wr_en),
      .i_tap_write_address  (u_can.u_taps.u_ram.i_wr_addr),
      .i_watch_address      (u_can.u_delay.watch_address)
  );

  // Start in reset
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  initial past_valid_r = 1'b0;

  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
  end

endmodule
