// Burst detector. Every matched filter sample runs through a short pipeline
// that forms each antenna's log power, one-symbol average and noise floor, runs
// the channel's squelch over the enabled antennas, and fires a burst start on an
// armed channel when a warm antenna crosses its ramp threshold after a calm
// spell, unless the frame sync may lock on the channel's next decisions. A
// fire also carries the diversity weights decided from the two floors.
// Samples are at least 40 cycles apart, longer than the pipeline, so every
// sample finds the state of the previous one written back.

module lrx_burst_detect
  import lrx_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  chan_mask_t                      i_enable,
    input  chan_mask_t   [NUM_ANTENNAS-1:0] i_antenna_enable,
    input  power_t                          i_ramp_delta,
    input  power_t                          i_squelch_open,
    input  power_t                          i_squelch_close,
    input  logic         [            15:0] i_squelch_hang,
    input  logic         [            15:0] i_bridge_time,
    input  logic         [             3:0] i_noise_shift,
    input  logic                            i_valid,
    input  mf_sample_t                      i_sample,
    input  chan_mask_t                      i_frame_open,
    input  chan_mask_t                      i_header_due,
    input  chan_event_t                     i_release,
    output logic                            o_burst_start_valid,
    output burst_start_t                    o_burst_start,
    output chan_event_t                     o_burst_event,
    output chan_mask_t                      o_squelch_open
);

  localparam int SUM4_W = POWER_W + 2;
  localparam int NOISE_FRAC_W = 16;
  localparam int NOISE_W = POWER_W + NOISE_FRAC_W;
  localparam int DIFF_W = NOISE_W + 1;
  localparam int SHIFT_W = 5;
  localparam int COUNT_W = 16;
  localparam int SEED_START = 64;
  localparam int WARM_W = 8;
  localparam int SEED_SCALE = 10;
  localparam int SLOW_EXTRA_SHIFT = 4;
  localparam int CALM_SAMPLES = 16;
  localparam int CALM_W = $clog2(CALM_SAMPLES + 1);
  localparam int PIPE_STAGES = 8;
  localparam int OCTAVE_W = 8;
  localparam int GAP_W = POWER_W + 1;
  localparam int OCTAVES_W = GAP_W - OCTAVE_W;
  localparam power_t MAX_POWER = power_t'(LOG_POWER_MAX);
  localparam power_t FLOOR_LIMIT = power_t'(FLOOR_MIN);
  localparam logic [GAP_W-1:0] GAP_HALF_OCTAVE = GAP_W'(2 ** (OCTAVE_W - 1));
  localparam antenna_mask_t BOTH_ANTENNAS = '1;

  typedef logic [WARM_W-1:0] warm_count_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NOISE_W-1:0] noise_t;
  typedef logic [CALM_W-1:0] calm_t;
  typedef logic [SQUARE_SUM_W-1:0] square_t;

  typedef enum logic {
    NOISE_HOLD,
    NOISE_STEP
  } noise_mode_e;

  // Stage 1: input
  logic s1_valid_r;
  chan_t s1_channel_r;
  period_t s1_period_r;
  mf_lane_t [NUM_ANTENNAS-1:0] s1_lane_r;

  // Stage 2: squares
  logic s2_valid_r;
  chan_t s2_channel_r;
  period_t s2_period_r;
  exponent_t s2_exponent_r[NUM_ANTENNAS];
  square_t s2_ii_r[NUM_ANTENNAS];
  square_t s2_qq_r[NUM_ANTENNAS];

  // Stage 3: sum of squares
  logic s3_valid_r;
  chan_t s3_channel_r;
  period_t s3_period_r;
  exponent_t s3_exponent_r[NUM_ANTENNAS];
  square_t s3_power_r[NUM_ANTENNAS];

  // Stage 4: leading one
  logic s4_valid_r;
  chan_t s4_channel_r;
  period_t s4_period_r;
  exponent_t s4_exponent_r[NUM_ANTENNAS];
  square_t s4_power_r[NUM_ANTENNAS];
  logic [LEAD_W-1:0] s4_lead_r[NUM_ANTENNAS];

  // Stage 5: log power, floors read
  logic s5_valid_r;
  chan_t s5_channel_r;
  period_t s5_period_r;
  power_t s5_log_r[NUM_ANTENNAS];
  logic [SUM4_W-1:0] sum4[NUM_ANTENNAS];
  power_t floor_read[NUM_ANTENNAS];
  logic b_noisier;
  power_t floor_gap;

  // Stage 6: short-term average and floors of the channel
  logic s6_valid_r;
  chan_t s6_channel_r;
  period_t s6_period_r;
  power_t s6_log_r[NUM_ANTENNAS];
  power_t s6_short_r[NUM_ANTENNAS];
  power_t s6_floor_r[NUM_ANTENNAS];
  logic s6_b_noisier_r;
  power_t s6_floor_gap_r;

  // Stage 7: noise floor update
  logic s7_valid_r;
  chan_t s7_channel_r;
  logic s7_step_r[NUM_ANTENNAS];
  logic signed [DIFF_W-1:0] s7_diff_r[NUM_ANTENNAS];
  logic [SHIFT_W-1:0] s7_shift_r[NUM_ANTENNAS];

  // Stage 8: noise floor write
  logic s8_valid_r;
  chan_t s8_channel_r;
  logic s8_step_r[NUM_ANTENNAS];
  noise_t s8_delta_r[NUM_ANTENNAS];

  // Per-antenna state
  power_t history_r[NUM_ANTENNAS][NUM_CHANNELS][3];
  noise_t noise_r[NUM_ANTENNAS][NUM_CHANNELS];
  warm_count_t count_r[NUM_ANTENNAS][NUM_CHANNELS];

  // Per-channel state
  chan_mask_t squelch_r;
  count_t below_r[NUM_CHANNELS];
  count_t quiet_r[NUM_CHANNELS];
  chan_mask_t armed_r;
  chan_mask_t bridged_r;
  calm_t calm_r[NUM_CHANNELS];
  chan_mask_t release_pending_r;
  chan_mask_t release_frame_r;
  chan_mask_t frame_seen_r;
  chan_mask_t after_frame_r;

  // Effective enables, also cleared with the channel
  chan_mask_t lane_enable[NUM_ANTENNAS];

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      lane_enable[lane] = i_antenna_enable[lane] & i_enable;
    end
  end

  // Pipeline valids
  logic s6_accept;
  logic s7_accept;
  logic s8_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
      s7_valid_r <= 1'b0;
      s8_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid && i_enable[i_sample.channel];
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_accept;
      s8_valid_r <= s7_accept;
    end
  end

  // Log power of both lanes
  always_ff @(posedge i_clk) begin
    s1_channel_r <= i_sample.channel;
    s1_period_r  <= i_sample.period;
    s1_lane_r    <= i_sample.lane;

    s2_channel_r <= s1_channel_r;
    s2_period_r  <= s1_period_r;
    s3_channel_r <= s2_channel_r;
    s3_period_r  <= s2_period_r;
    s4_channel_r <= s3_channel_r;
    s4_period_r  <= s3_period_r;
    s5_channel_r <= s4_channel_r;
    s5_period_r  <= s4_period_r;
    s6_channel_r <= s5_channel_r;
    s6_period_r  <= s5_period_r;

    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      s2_exponent_r[lane] <= s1_lane_r[lane].exponent;
      s2_ii_r[lane] <= square_t'(s1_lane_r[lane].i * s1_lane_r[lane].i);
      s2_qq_r[lane] <= square_t'(s1_lane_r[lane].q * s1_lane_r[lane].q);

      s3_exponent_r[lane] <= s2_exponent_r[lane];
      s3_power_r[lane] <= s2_ii_r[lane] + s2_qq_r[lane];

      s4_exponent_r[lane] <= s3_exponent_r[lane];
      s4_power_r[lane] <= s3_power_r[lane];
      s4_lead_r[lane] <= leading_one(s3_power_r[lane]);

      s5_log_r[lane] <= log_power(s4_power_r[lane], s4_lead_r[lane], s4_exponent_r[lane]);

      s6_log_r[lane] <= s5_log_r[lane];
      s6_short_r[lane] <= POWER_W'(sum4[lane] >> 2);
      s6_floor_r[lane] <= floor_read[lane];
    end
    s6_b_noisier_r <= b_noisier;
    s6_floor_gap_r <= floor_gap;
  end

  // Short-term average over the last four samples
  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      sum4[lane] = SUM4_W'(s5_log_r[lane]) + SUM4_W'(history_r[lane][s5_channel_r][0])
                   + SUM4_W'(history_r[lane][s5_channel_r][1])
                   + SUM4_W'(history_r[lane][s5_channel_r][2]);
    end
  end

  // Floors and their gap, read a cycle early
  // A floor changes only in stage 8 of its own channel's sample or while its
  // antenna is disabled, and in the second case the antenna is not warm in
  // stage 6, so the copy taken here is the floor before this sample's update.
  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      floor_read[lane] = noise_r[lane][s5_channel_r][NOISE_W-1-:POWER_W];
    end
    b_noisier = floor_read[ANTENNA_B] >= floor_read[ANTENNA_A];
    floor_gap = b_noisier ? floor_read[ANTENNA_B] - floor_read[ANTENNA_A]
                          : floor_read[ANTENNA_A] - floor_read[ANTENNA_B];
  end

  // Antenna terms of the sample in stage 6
  logic [NUM_ANTENNAS-1:0] lane_on;
  warm_count_t count_now[NUM_ANTENNAS];
  logic [NUM_ANTENNAS-1:0] warm_lane;
  logic [NUM_ANTENNAS-1:0] seeding_lane;
  logic [NUM_ANTENNAS-1:0] above_lane;
  logic [NUM_ANTENNAS-1:0] low_lane;
  logic [NUM_ANTENNAS-1:0] open_lane;
  logic [NUM_ANTENNAS-1:0] close_lane;
  logic [NUM_ANTENNAS-1:0] floor_valid;
  logic [POWER_W:0] threshold[NUM_ANTENNAS];
  logic [POWER_W:0] calm_level[NUM_ANTENNAS];

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      lane_on[lane] = lane_enable[lane][s6_channel_r];
      count_now[lane] = count_r[lane][s6_channel_r];
      warm_lane[lane] = lane_on[lane] && count_now[lane] == WARM_W'(FLOOR_WARMUP);
      seeding_lane[lane] = lane_on[lane] && count_now[lane] >= WARM_W'(SEED_START)
                           && !warm_lane[lane];
      threshold[lane] = {1'b0, s6_floor_r[lane]} + {1'b0, i_ramp_delta};
      calm_level[lane] = {1'b0, s6_floor_r[lane]} + {2'b0, i_ramp_delta[POWER_W-1:1]};
      above_lane[lane] = warm_lane[lane] && ({1'b0, s6_short_r[lane]} > threshold[lane]);
      low_lane[lane] = {1'b0, s6_short_r[lane]} <= calm_level[lane];
      open_lane[lane] = lane_on[lane] && s6_short_r[lane] >= i_squelch_open;
      close_lane[lane] = !lane_on[lane] || s6_short_r[lane] < i_squelch_close;
      floor_valid[lane] = warm_lane[lane] && s6_floor_r[lane] >= FLOOR_LIMIT;
    end
  end

  // Channel terms
  logic warm;
  logic above;
  logic low;
  logic open_level;
  logic close_level;

  assign warm = |warm_lane;
  assign above = |above_lane;
  assign low = &(low_lane | ~warm_lane);
  assign open_level = |open_lane;
  assign close_level = &close_lane;

  // Squelch
  logic   squelch_nxt;
  count_t below_nxt;
  count_t quiet_nxt;
  count_t hang_limit;
  count_t bridge_limit;

  assign s6_accept = s6_valid_r && i_enable[s6_channel_r];
  assign hang_limit = (i_squelch_hang == '0) ? count_t'(1) : i_squelch_hang;
  assign bridge_limit = (i_bridge_time == '0) ? count_t'(1) : i_bridge_time;

  always_comb begin
    squelch_nxt = squelch_r[s6_channel_r];
    below_nxt   = below_r[s6_channel_r];
    if (!squelch_r[s6_channel_r]) begin
      if (open_level) begin
        squelch_nxt = 1'b1;
        below_nxt   = '0;
      end
    end else if (close_level) begin
      below_nxt = below_r[s6_channel_r] + 1'b1;
      if (below_nxt >= hang_limit) begin
        squelch_nxt = 1'b0;
        below_nxt   = '0;
      end
    end else begin
      below_nxt = '0;
    end
  end

  always_comb begin
    quiet_nxt = '0;
    if (!squelch_nxt) begin
      quiet_nxt = (quiet_r[s6_channel_r] == '1) ? quiet_r[s6_channel_r]
                                                  : quiet_r[s6_channel_r] + 1'b1;
    end
  end

  // Ramp and arming
  logic  primed;
  logic  header_due;
  logic  fire;
  logic  wait_header;
  logic  release_used;
  logic  frame_release;
  logic  after_frame_now;
  logic  after_frame_nxt;
  calm_t calm_nxt;
  logic  arm_rule;
  logic  held;
  logic  armed_nxt;
  logic  bridged_nxt;

  assign release_used = release_pending_r[s6_channel_r];
  assign frame_release = release_used && release_frame_r[s6_channel_r];
  assign after_frame_now = after_frame_r[s6_channel_r] || frame_release;
  assign after_frame_nxt = after_frame_now && above && !fire;
  assign primed = calm_r[s6_channel_r] == calm_t'(CALM_SAMPLES);

  // A ramp waits while the frame sync holds a header check due on one of the
  // channel's next two decisions. Those decisions leave the timing unit only
  // after this sample, so a burst start here could abort a frame that locks.
  assign header_due = i_header_due[s6_channel_r];
  assign held = armed_r[s6_channel_r] && (!i_frame_open[s6_channel_r] || bridged_r[s6_channel_r]);
  assign fire = held && above && primed && !header_due;
  assign wait_header = held && above && primed && header_due;

  // Calm spell before a ramp
  // A rise counts only after 16 samples in a row at or below half the ramp
  // delta. The envelope nulls of D8PSK pull the log average under the
  // threshold for a few samples inside a burst, and a plain edge would fire on
  // the recovery whenever the channel has been armed inside the burst. After
  // the release of a complete frame the burst is over, so the first sample
  // under the threshold completes the spell and a burst a few symbols later
  // still fires on its own ramp. The frame sync drops frame_open in the cycle
  // of that release, so we remember frame_open since the channel's last sample.
  always_comb begin
    calm_nxt = calm_r[s6_channel_r];
    if (!warm) begin
      calm_nxt = calm_t'(CALM_SAMPLES);
    end else if (above && !wait_header) begin
      calm_nxt = '0;
    end else if (after_frame_now) begin
      calm_nxt = calm_t'(CALM_SAMPLES);
    end else if (low) begin
      calm_nxt = primed ? calm_r[s6_channel_r] : calm_r[s6_channel_r] + 1'b1;
    end else if (!primed) begin
      calm_nxt = '0;
    end
  end

  // An arming taken outside a frame is dropped on the first sample with the
  // frame open unless the bridge rule holds there. Otherwise the re-arm on the
  // ramp before the squelch opens lets a short fade abort the frame.
  always_comb begin
    if (!i_frame_open[s6_channel_r]) begin
      arm_rule = !squelch_nxt || release_used;
    end else begin
      arm_rule = quiet_nxt >= bridge_limit;
    end
    armed_nxt   = !fire && (held || (warm && arm_rule));
    bridged_nxt = i_frame_open[s6_channel_r] && armed_nxt;
  end

  // Diversity weights, with s6_b_noisier_r also the index of the noisier lane
  logic [OCTAVES_W-1:0] octaves;
  logic capped;
  weights_t weights_nxt;

  assign octaves = OCTAVES_W'(({1'b0, s6_floor_gap_r} + GAP_HALF_OCTAVE) >> OCTAVE_W);
  assign capped  = octaves > OCTAVES_W'(WEIGHT_CAP);

  always_comb begin
    weights_nxt.mask = above_lane;
    weights_nxt.shifted = 1'(ANTENNA_A);
    weights_nxt.shift = '0;
    if (&floor_valid) begin
      weights_nxt.shifted = s6_b_noisier_r;
      if (!capped) begin
        weights_nxt.mask  = BOTH_ANTENNAS;
        weights_nxt.shift = WEIGHT_SHIFT_W'(octaves);
      end else if (above_lane[!s6_b_noisier_r]) begin  // the quieter lane's ramp fired
        weights_nxt.mask = antenna_mask_t'(1 << !s6_b_noisier_r);
      end else begin  // the noisier lane's ramp fired alone
        weights_nxt.mask = antenna_mask_t'(1 << s6_b_noisier_r);
      end
    end else if (|floor_valid) begin
      weights_nxt.mask = floor_valid;
    end
  end

  // Noise floor steps
  // The seed sums the log powers of samples 64 to 127 scaled by 2**10, so the
  // floor holds their exact mean once they are in. Earlier samples still carry
  // the empty matched filter history and the front end's start-up zeros.
  noise_mode_e mode_nxt[NUM_ANTENNAS];
  logic signed [DIFF_W-1:0] diff_nxt[NUM_ANTENNAS];
  logic [SHIFT_W-1:0] shift_nxt[NUM_ANTENNAS];
  noise_t target[NUM_ANTENNAS];
  noise_t seed_step[NUM_ANTENNAS];

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      target[lane] = {s6_short_r[lane], NOISE_FRAC_W'(0)};
      seed_step[lane] = noise_t'({s6_log_r[lane], SEED_SCALE'(0)});
      mode_nxt[lane] = NOISE_HOLD;
      diff_nxt[lane] = $signed({1'b0, target[lane]}) - $signed({1'b0, noise_r[lane][s6_channel_r]});
      shift_nxt[lane] = SHIFT_W'(i_noise_shift);
      if (seeding_lane[lane]) begin
        mode_nxt[lane]  = NOISE_STEP;
        diff_nxt[lane]  = $signed({1'b0, seed_step[lane]});
        shift_nxt[lane] = '0;
      end else if (warm_lane[lane] && !squelch_nxt) begin
        mode_nxt[lane] = NOISE_STEP;
      end
      if (above_lane[lane]) begin
        shift_nxt[lane] = shift_nxt[lane] + SHIFT_W'(SLOW_EXTRA_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s7_channel_r <= s6_channel_r;
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      s7_step_r[lane]  <= mode_nxt[lane] == NOISE_STEP;
      s7_diff_r[lane]  <= diff_nxt[lane];
      s7_shift_r[lane] <= shift_nxt[lane];
    end
  end

  assign s7_accept = s7_valid_r && i_enable[s7_channel_r];

  // The shifted step gets a cycle of its own to keep the barrel shift out of
  // the accumulator write-back, which fans out to every channel.
  always_ff @(posedge i_clk) begin
    s8_channel_r <= s7_channel_r;
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      s8_step_r[lane]  <= s7_step_r[lane] && lane_enable[lane][s7_channel_r];
      s8_delta_r[lane] <= NOISE_W'(s7_diff_r[lane] >>> s7_shift_r[lane]);
    end
  end

  assign s8_accept = s8_valid_r && i_enable[s8_channel_r];

  // Release pulses and frame activity per channel
  chan_mask_t release_hit;
  chan_mask_t frame_seen;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      release_hit[channel] = i_release.valid && i_release.channel == chan_t'(channel);
      frame_seen[channel]  = frame_seen_r[channel] || i_frame_open[channel];
    end
  end

  // Channel state write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      squelch_r         <= '0;
      armed_r           <= '0;
      bridged_r         <= '0;
      release_pending_r <= '0;
      release_frame_r   <= '0;
      frame_seen_r      <= '0;
      after_frame_r     <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        below_r[channel] <= '0;
        quiet_r[channel] <= '0;
        calm_r[channel]  <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          squelch_r[channel]         <= 1'b0;
          armed_r[channel]           <= 1'b0;
          bridged_r[channel]         <= 1'b0;
          release_pending_r[channel] <= 1'b0;
          release_frame_r[channel]   <= 1'b0;
          frame_seen_r[channel]      <= 1'b0;
          after_frame_r[channel]     <= 1'b0;
          below_r[channel]           <= '0;
          quiet_r[channel]           <= '0;
          calm_r[channel]            <= '0;
        end else if (s6_accept && s6_channel_r == chan_t'(channel)) begin
          squelch_r[channel] <= squelch_nxt;
          below_r[channel] <= below_nxt;
          quiet_r[channel] <= quiet_nxt;
          armed_r[channel] <= armed_nxt;
          bridged_r[channel] <= bridged_nxt;
          calm_r[channel] <= calm_nxt;
          after_frame_r[channel] <= after_frame_nxt;
          frame_seen_r[channel] <= i_frame_open[channel];
          release_pending_r[channel] <= release_hit[channel];
          release_frame_r[channel] <= release_hit[channel] && frame_seen[channel];
        end else begin
          frame_seen_r[channel] <= frame_seen[channel];
          if (release_hit[channel]) begin
            release_pending_r[channel] <= 1'b1;
            release_frame_r[channel]   <= release_frame_r[channel] || frame_seen[channel];
          end
        end
      end
    end
  end

  // Antenna state write-back
  // A step computed while the antenna was disabled in stage 6 or 7 is dropped,
  // so an enable that rises in between starts from a clean floor.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          history_r[lane][channel] <= '{default: '0};
          noise_r[lane][channel]   <= '0;
          count_r[lane][channel]   <= '0;
        end
      end
    end else begin
      for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (!lane_enable[lane][channel]) begin
            history_r[lane][channel] <= '{default: '0};
            noise_r[lane][channel]   <= '0;
            count_r[lane][channel]   <= '0;
          end else begin
            if (s6_accept && s6_channel_r == chan_t'(channel)) begin
              history_r[lane][channel][0] <= s6_log_r[lane];
              history_r[lane][channel][1] <= history_r[lane][channel][0];
              history_r[lane][channel][2] <= history_r[lane][channel][1];
              count_r[lane][channel] <= (count_r[lane][channel] == WARM_W'(FLOOR_WARMUP))
                                        ? count_r[lane][channel] : count_r[lane][channel] + 1'b1;
            end
            if (s8_accept && s8_channel_r == chan_t'(channel) && s8_step_r[lane]) begin
              noise_r[lane][channel] <= noise_r[lane][channel] + s8_delta_r[lane];
            end
          end
        end
      end
    end
  end

  // Burst start event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_burst_start_valid <= 1'b0;
    end else begin
      o_burst_start_valid <= s6_accept && fire;
    end
  end

  always_ff @(posedge i_clk) begin
    o_burst_start.channel <= s6_channel_r;
    o_burst_start.period  <= s6_period_r;
    o_burst_start.weights <= weights_nxt;
  end

  assign o_burst_event.valid = o_burst_start_valid;
  assign o_burst_event.channel = o_burst_start.channel;
  assign o_squelch_open = squelch_r & i_enable;

`ifndef SYNTHESIS
  logic [PIPE_STAGES-1:0] in_flight;
  assign in_flight = {
    s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r, s5_valid_r, s6_valid_r, s7_valid_r, s8_valid_r
  };

  spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_flight == '0)
  else $error("lrx_burst_detect: sample arrived while another is in the pipeline");

  calm_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_valid_r |-> calm_r[s6_channel_r] <= calm_t'(CALM_SAMPLES))
  else $error("lrx_burst_detect: calm count out of range");

  fire_after_calm_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && fire |-> primed && calm_nxt == '0)
  else $error("lrx_burst_detect: fired without a calm spell");

  frame_release_pending_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && release_frame_r[s6_channel_r] |-> release_used)
  else $error("lrx_burst_detect: frame release flag without a pending release");

  fire_armed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && fire |-> armed_r[s6_channel_r] && !armed_nxt)
  else $error("lrx_burst_detect: fired on a channel that was not armed");

  disarmed_after_fire_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_burst_start_valid |-> !armed_r[o_burst_start.channel])
  else $error("lrx_burst_detect: channel still armed after a burst start");

  // Arming inside a frame and waits for a header check
  fire_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && fire |->
                   (!i_frame_open[s6_channel_r] || bridged_r[s6_channel_r])
                   && !i_header_due[s6_channel_r])
  else $error("lrx_burst_detect: fired in an open frame without a bridge or with a header due");

  wait_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && armed_r[s6_channel_r] && i_header_due[s6_channel_r]
                   && (!i_frame_open[s6_channel_r] || bridged_r[s6_channel_r]) && above && primed
                   |-> !fire && armed_nxt && calm_nxt == calm_t'(CALM_SAMPLES))
  else $error("lrx_burst_detect: a ramp waiting for a header check lost its arming or spell");

  bridge_arm_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && i_frame_open[s6_channel_r] && !bridged_r[s6_channel_r]
                   && armed_nxt |-> warm && quiet_nxt >= bridge_limit)
  else $error("lrx_burst_detect: armed in a frame without the bridge rule");

  bridge_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && bridged_r[s6_channel_r] && !fire |-> armed_nxt)
  else $error("lrx_burst_detect: bridged channel disarmed without a burst start");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_bridge_check
    // frame_seen_r holds frame_open of the bridging sample until the next one
    bridged_armed_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     bridged_r[channel] |-> armed_r[channel] && frame_seen_r[channel])
    else $error("lrx_burst_detect: bridged channel not armed or without an open frame");
  end

  fire_mask_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && fire |->
                   weights_nxt.mask != '0 && (weights_nxt.mask & ~warm_lane) == '0)
  else $error("lrx_burst_detect: burst start with an empty mask or a cold antenna in it");

  // Weights formed again from the floor copies and ramps of stage 6, one
  // property per floor case. Beyond the cap the quieter lane takes the burst
  // alone if its ramp fired, and the noisier lane if not.
  localparam antenna_mask_t ONLY_A = antenna_mask_t'(1 << ANTENNA_A);
  localparam antenna_mask_t ONLY_B = antenna_mask_t'(1 << ANTENNA_B);

  logic spec_b_noisier;
  logic [GAP_W-1:0] spec_gap;
  logic [OCTAVES_W-1:0] spec_octaves;
  antenna_mask_t spec_capped_mask;

  always_comb begin
    spec_b_noisier = s6_floor_r[ANTENNA_B] >= s6_floor_r[ANTENNA_A];
    if (spec_b_noisier) begin
      spec_gap = GAP_W'(s6_floor_r[ANTENNA_B]) - GAP_W'(s6_floor_r[ANTENNA_A]);
      spec_capped_mask = above_lane[ANTENNA_A] ? ONLY_A : ONLY_B;
    end else begin
      spec_gap = GAP_W'(s6_floor_r[ANTENNA_A]) - GAP_W'(s6_floor_r[ANTENNA_B]);
      spec_capped_mask = above_lane[ANTENNA_B] ? ONLY_B : ONLY_A;
    end
    spec_octaves = OCTAVES_W'((spec_gap + GAP_HALF_OCTAVE) >> OCTAVE_W);
  end

  fire_weights_both_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && fire && floor_valid == BOTH_ANTENNAS |->
                   weights_nxt.shifted == spec_b_noisier
                   && ((spec_octaves <= OCTAVES_W'(WEIGHT_CAP)
                        && weights_nxt.mask == BOTH_ANTENNAS
                        && OCTAVES_W'(weights_nxt.shift) == spec_octaves)
                       || (spec_octaves > OCTAVES_W'(WEIGHT_CAP)
                           && weights_nxt.mask == spec_capped_mask
                           && weights_nxt.shift == '0)))
  else $error("lrx_burst_detect: weights of two valid floors differ from the rule");

  fire_weights_one_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && fire && $onehot(floor_valid) |->
                   weights_nxt.mask == floor_valid && weights_nxt.shifted == 1'(ANTENNA_A)
                   && weights_nxt.shift == '0)
  else $error("lrx_burst_detect: weights of one valid floor differ from the rule");

  fire_weights_none_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && fire && floor_valid == '0 |->
                   weights_nxt.mask == above_lane && weights_nxt.shifted == 1'(ANTENNA_A)
                   && weights_nxt.shift == '0)
  else $error("lrx_burst_detect: weights without a valid floor differ from the rule");

  chan_mask_t lane_enable_r[NUM_ANTENNAS];
  chan_mask_t [NUM_ANTENNAS-1:0] antenna_enable_r;

  warm_count_t count_seen_r[NUM_ANTENNAS][NUM_CHANNELS];
  chan_mask_t written_r;

  // The copies take the reset too. Reset clears every antenna like a disable,
  // and an unreset copy would compare pre-reset values with the cleared state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_enable_r <= '{default: '0};
      antenna_enable_r <= '0;
      count_seen_r <= '{default: '{default: '0}};
      written_r <= '0;
    end else begin
      lane_enable_r <= lane_enable;
      antenna_enable_r <= i_antenna_enable;
      count_seen_r <= count_r;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        written_r[channel] <= s6_accept && s6_channel_r == chan_t'(channel);
      end
    end
  end

  for (genvar lane = 0; lane < NUM_ANTENNAS; lane++) begin : gen_lane_check
    // The floor copied in stage 5 is the live floor in stage 6 on a warm antenna
    floor_copy_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s6_valid_r && warm_lane[lane] |->
                     s6_floor_r[lane] == noise_r[lane][s6_channel_r][NOISE_W-1-:POWER_W])
    else $error("lrx_burst_detect: floor copy differs from the floor");

    disabled_terms_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s6_valid_r && !lane_on[lane] |->
                     !warm_lane[lane] && !above_lane[lane] && !open_lane[lane] && close_lane[lane]
                     && !floor_valid[lane] && mode_nxt[lane] == NOISE_HOLD)
    else $error("lrx_burst_detect: a disabled antenna takes part");

    floor_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s6_valid_r |-> s6_floor_r[lane] <= MAX_POWER)
    else $error("lrx_burst_detect: noise floor out of range");

    floor_unseeded_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s6_accept && count_now[lane] <= WARM_W'(SEED_START) |->
                     noise_r[lane][s6_channel_r] == '0)
    else $error("lrx_burst_detect: noise floor moved before its seed");

    log_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s5_valid_r |-> s5_log_r[lane] <= MAX_POWER)
    else $error("lrx_burst_detect: log power out of range");

    // An antenna's state of a channel moves only with that channel's sample,
    // and a disabled antenna keeps its state cleared
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel_check
      antenna_cleared_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       !lane_enable_r[lane][channel] |->
                       count_r[lane][channel] == '0 && noise_r[lane][channel] == '0
                       && history_r[lane][channel][0] == '0 && history_r[lane][channel][1] == '0
                       && history_r[lane][channel][2] == '0)
      else $error("lrx_burst_detect: disabled antenna state not cleared");

      antenna_count_written_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       lane_enable_r[lane][channel]
                       && count_r[lane][channel] != count_seen_r[lane][channel]
                       |-> written_r[channel])
      else $error("lrx_burst_detect: antenna count moved without a sample of its channel");
    end
  end

  // Lockstep of the two lanes. Every stage register holds one channel for
  // both lanes, so what can drift apart is where a lane's state is written.
  // While both antennas of a channel are enabled, their sample counts step
  // on the same cycle until one of them is warm, and a sample that found
  // both counts equal in stage 6 steps both floors in stage 8 or neither.
  logic count_moved[NUM_ANTENNAS][NUM_CHANNELS];
  logic count_running[NUM_ANTENNAS][NUM_CHANNELS];
  logic s7_lanes_level_r;
  logic s8_lanes_level_r;

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        count_moved[lane][channel] = count_r[lane][channel] != count_seen_r[lane][channel];
        count_running[lane][channel] = lane_enable_r[lane][channel]
                                       && count_seen_r[lane][channel] != WARM_W'(FLOOR_WARMUP);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_lanes_level_r <= 1'b0;
      s8_lanes_level_r <= 1'b0;
    end else begin
      s7_lanes_level_r <= &lane_on && count_now[ANTENNA_A] == count_now[ANTENNA_B];
      s8_lanes_level_r <= s7_lanes_level_r && lane_enable[ANTENNA_A][s7_channel_r]
                          && lane_enable[ANTENNA_B][s7_channel_r];
    end
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_lockstep_check
    antenna_lockstep_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     count_running[ANTENNA_A][channel] && count_running[ANTENNA_B][channel] |->
                     count_moved[ANTENNA_A][channel] == count_moved[ANTENNA_B][channel])
    else $error("lrx_burst_detect: the antenna counts of a channel stepped on different cycles");
  end

  floor_lockstep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s8_valid_r && s8_lanes_level_r |-> s8_step_r[ANTENNA_A] == s8_step_r[ANTENNA_B])
  else $error("lrx_burst_detect: the floors of a sample stepped in one lane only");

  // Cover points
  logic [NUM_ANTENNAS-1:0] cold_floor;
  chan_mask_t antenna_enable_change;

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      cold_floor[lane] = warm_lane[lane] && s6_floor_r[lane] < FLOOR_LIMIT;
    end
    antenna_enable_change = '0;
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      antenna_enable_change |= i_antenna_enable[lane] ^ antenna_enable_r[lane];
    end
  end

  cover_weight_cap_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_accept && fire && (&floor_valid) && capped);

  cover_floor_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s6_accept && fire && |cold_floor);

  cover_weight_cap_noisier :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_accept && fire && (&floor_valid) && capped
    && weights_nxt.mask == antenna_mask_t'(1 << s6_b_noisier_r));

  cover_both_antennas :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_accept && fire && weights_nxt.mask == BOTH_ANTENNAS);

  cover_arming_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_accept && i_frame_open[s6_channel_r] && armed_r[s6_channel_r] && !bridged_r[s6_channel_r]
    && !fire && !armed_nxt);

  cover_rise_at_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_accept && i_frame_open[s6_channel_r] && armed_r[s6_channel_r] && !bridged_r[s6_channel_r]
    && above && primed);

  cover_wait_for_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s6_accept && wait_header);

  cover_antenna_enable_mid_frame :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(antenna_enable_change & i_frame_open));
`endif

endmodule
