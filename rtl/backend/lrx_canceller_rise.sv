// Rise detector of the interference canceller. For every victim sample at the
// delay line's input it forms each antenna's log power, runs a short and a
// slow average of it and starts the slow-step hold when the short average
// rises RISE_DELTA above the slow one, once RISE_WARMUP samples of the channel
// came before this one. Until then the slow average follows the short one, so
// the noise floor is in place when the warm-up ends. The state of a channel is
// read and written back within seven cycles, so a sample always finds the
// previous one of any channel written back.

module lrx_canceller_rise
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  chan_mask_t                    i_enable,
    input  logic                          i_valid,
    input  chan_t                         i_channel,
    input  cf_lane_t   [NUM_ANTENNAS-1:0] i_lane,
    output logic                          o_valid,
    output logic                          o_hold
);

  localparam int SHORT_SHIFT = 2;
  localparam int SLOW_SHIFT = 6;
  localparam int DIFF_W = RISE_W + 1;
  localparam int LEVEL_W = POWER_W + 1;
  localparam logic [RISE_COUNT_W-1:0] WARM_COUNT = RISE_COUNT_W'(CANCEL_RISE_WARMUP);
  localparam logic [RISE_HOLD_W-1:0] HOLD_START = RISE_HOLD_W'(CANCEL_RISE_HOLD);
  localparam logic [LEVEL_W-1:0] DELTA = LEVEL_W'(CANCEL_RISE_DELTA);

  typedef logic [SQUARE_SUM_W-1:0] square_t;
  typedef logic [RISE_W-1:0] average_t;

  // Stage valids, each dropped when its channel is disabled on the way
  logic  s1_valid_r;
  logic  s2_valid_r;
  logic  s3_valid_r;
  logic  s4_valid_r;
  logic  s5_valid_r;
  logic  s6_valid_r;
  logic  s7_valid_r;
  chan_t s1_channel_r;
  chan_t s2_channel_r;
  chan_t s3_channel_r;
  chan_t s4_channel_r;
  chan_t s5_channel_r;
  chan_t s6_channel_r;
  chan_t s7_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
      s7_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid && i_enable[i_channel];
      s2_valid_r <= s1_valid_r && i_enable[s1_channel_r];
      s3_valid_r <= s2_valid_r && i_enable[s2_channel_r];
      s4_valid_r <= s3_valid_r && i_enable[s3_channel_r];
      s5_valid_r <= s4_valid_r && i_enable[s4_channel_r];
      s6_valid_r <= s5_valid_r && i_enable[s5_channel_r];
      s7_valid_r <= s6_valid_r && i_enable[s6_channel_r];
    end
  end

  always_ff @(posedge i_clk) begin
    s1_channel_r <= i_channel;
    s2_channel_r <= s1_channel_r;
    s3_channel_r <= s2_channel_r;
    s4_channel_r <= s3_channel_r;
    s5_channel_r <= s4_channel_r;
    s6_channel_r <= s5_channel_r;
    s7_channel_r <= s6_channel_r;
  end

  // Log power of both lanes
  square_t s1_ii_r[NUM_ANTENNAS];
  square_t s1_qq_r[NUM_ANTENNAS];
  exponent_t s1_exponent_r[NUM_ANTENNAS];
  square_t s2_power_r[NUM_ANTENNAS];
  exponent_t s2_exponent_r[NUM_ANTENNAS];
  square_t s3_power_r[NUM_ANTENNAS];
  logic [LEAD_W-1:0] s3_lead_r[NUM_ANTENNAS];
  exponent_t s3_exponent_r[NUM_ANTENNAS];
  power_t s4_log_r[NUM_ANTENNAS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      s1_ii_r[lane] <= square_t'(i_lane[lane].i * i_lane[lane].i);
      s1_qq_r[lane] <= square_t'(i_lane[lane].q * i_lane[lane].q);
      s1_exponent_r[lane] <= i_lane[lane].exponent;

      s2_power_r[lane] <= s1_ii_r[lane] + s1_qq_r[lane];
      s2_exponent_r[lane] <= s1_exponent_r[lane];

      s3_power_r[lane] <= s2_power_r[lane];
      s3_lead_r[lane] <= leading_one(s2_power_r[lane]);
      s3_exponent_r[lane] <= s2_exponent_r[lane];

      s4_log_r[lane] <= log_power(s3_power_r[lane], s3_lead_r[lane], s3_exponent_r[lane]);
    end
  end

  // Per-channel state
  average_t short_r[NUM_ANTENNAS][NUM_CHANNELS];
  average_t slow_r[NUM_ANTENNAS][NUM_CHANNELS];
  logic [RISE_COUNT_W-1:0] count_r[NUM_CHANNELS];
  logic [RISE_HOLD_W-1:0] hold_r[NUM_CHANNELS];

  // Short average
  logic signed [DIFF_W-1:0] short_step[NUM_ANTENNAS];
  average_t s5_short_r[NUM_ANTENNAS];
  average_t s5_slow_r[NUM_ANTENNAS];
  logic [RISE_COUNT_W-1:0] s5_count_r;
  logic s5_warm_r;
  logic [RISE_HOLD_W-1:0] s5_hold_r;

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      short_step[lane] = ($signed({1'b0, RISE_W'({s4_log_r[lane], RISE_FRAC_W'(0)})}) -
                          $signed({1'b0, short_r[lane][s4_channel_r]})) >>> SHORT_SHIFT;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      s5_short_r[lane] <= RISE_W'($signed({1'b0, short_r[lane][s4_channel_r]}) + short_step[lane]);
      s5_slow_r[lane]  <= slow_r[lane][s4_channel_r];
    end
    s5_count_r <= (count_r[s4_channel_r] == WARM_COUNT) ? WARM_COUNT : count_r[s4_channel_r] + 1'b1;
    s5_warm_r <= count_r[s4_channel_r] == WARM_COUNT;
    s5_hold_r <= hold_r[s4_channel_r];
  end

  // Slow average, the short one during the warm-up
  logic signed [DIFF_W-1:0] slow_step[NUM_ANTENNAS];
  average_t s6_short_r[NUM_ANTENNAS];
  average_t s6_slow_r[NUM_ANTENNAS];
  logic [RISE_COUNT_W-1:0] s6_count_r;
  logic s6_warm_r;
  logic [RISE_HOLD_W-1:0] s6_hold_r;

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      slow_step[lane] = ($signed({1'b0, s5_short_r[lane]}) - $signed({1'b0, s5_slow_r[lane]})) >>>
          SLOW_SHIFT;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      s6_short_r[lane] <= s5_short_r[lane];
      if (s5_warm_r) begin
        s6_slow_r[lane] <= RISE_W'($signed({1'b0, s5_slow_r[lane]}) + slow_step[lane]);
      end else begin
        s6_slow_r[lane] <= s5_short_r[lane];
      end
    end
    s6_count_r <= s5_count_r;
    s6_warm_r  <= s5_warm_r;
    s6_hold_r  <= s5_hold_r;
  end

  // Rise and hold
  logic [NUM_ANTENNAS-1:0] rise_lane;
  logic rise;
  logic [RISE_HOLD_W-1:0] hold_nxt;
  average_t s7_short_r[NUM_ANTENNAS];
  average_t s7_slow_r[NUM_ANTENNAS];
  logic [RISE_COUNT_W-1:0] s7_count_r;
  logic [RISE_HOLD_W-1:0] s7_hold_r;

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      rise_lane[lane] = s6_warm_r
                        && LEVEL_W'(s6_short_r[lane] >> RISE_FRAC_W)
                           > LEVEL_W'(s6_slow_r[lane] >> RISE_FRAC_W) + DELTA;
    end
    rise = |rise_lane;
    if (rise) begin
      hold_nxt = HOLD_START;
    end else if (s6_hold_r != '0) begin
      hold_nxt = s6_hold_r - 1'b1;
    end else begin
      hold_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s7_short_r <= s6_short_r;
    s7_slow_r  <= s6_slow_r;
    s7_count_r <= s6_count_r;
    s7_hold_r  <= hold_nxt;
  end

  assign o_valid = s7_valid_r;
  assign o_hold  = s7_hold_r != '0;

  // State write-back, held clear while the channel is disabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
          short_r[lane][channel] <= '0;
          slow_r[lane][channel]  <= '0;
        end
        count_r[channel] <= '0;
        hold_r[channel]  <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
            short_r[lane][channel] <= '0;
            slow_r[lane][channel]  <= '0;
          end
          count_r[channel] <= '0;
          hold_r[channel]  <= '0;
        end else if (s7_valid_r && s7_channel_r == chan_t'(channel)) begin
          for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
            short_r[lane][channel] <= s7_short_r[lane];
            slow_r[lane][channel]  <= s7_slow_r[lane];
          end
          count_r[channel] <= s7_count_r;
          hold_r[channel]  <= s7_hold_r;
        end
      end
    end
  end

`ifndef SYNTHESIS
  localparam int PIPE_STAGES = 7;
  localparam average_t AVERAGE_MAX = RISE_W'(LOG_POWER_MAX) << RISE_FRAC_W;

  logic [PIPE_STAGES-1:0] in_flight;
  assign in_flight = {
    s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r, s5_valid_r, s6_valid_r, s7_valid_r
  };

  spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_flight == '0)
  else $error("lrx_canceller_rise: sample arrived while another is in the pipeline");

  // Every stage follows the one before it, also in the first cycle after reset
  stage_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_flight[PIPE_STAGES-2:0] != '0 |-> $past(
      i_rst_n
  ) && (in_flight[PIPE_STAGES-2:0] & ~$past(
      in_flight[PIPE_STAGES-1:1]
  )) == '0)
  else $error("lrx_canceller_rise: a stage is valid without its predecessor");

  first_stage_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> $past(i_valid && i_rst_n))
  else $error("lrx_canceller_rise: first stage valid without a sample");

  for (genvar lane = 0; lane < NUM_ANTENNAS; lane++) begin : gen_lane_check
    log_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s4_valid_r |-> s4_log_r[lane] <= power_t'(LOG_POWER_MAX))
    else $error("lrx_canceller_rise: log power out of range");

    average_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s7_valid_r |-> s7_short_r[lane] <= AVERAGE_MAX && s7_slow_r[lane] <= AVERAGE_MAX)
    else $error("lrx_canceller_rise: average out of range");
  end

  // The slow average holds the short one until the warm-up ends
  for (genvar lane = 0; lane < NUM_ANTENNAS; lane++) begin : gen_warmup_check
    warmup_floor_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s6_valid_r && !s6_warm_r |-> s6_slow_r[lane] == s6_short_r[lane])
    else $error("lrx_canceller_rise: slow average apart from the short one in the warm-up");
  end

  cover_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s7_valid_r && rise);
`endif

endmodule
