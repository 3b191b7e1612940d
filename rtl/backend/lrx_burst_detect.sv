// Burst detector. Every matched filter sample goes through a short pipeline
// that forms its log2 power, the one-symbol average and the noise floor of its
// channel, runs the squelch, and fires a burst start on an armed channel whose
// short-term power crosses the ramp threshold after a calm spell near the
// floor. Channel state lives in register arrays; samples are at least 40
// cycles apart, which is longer than the pipeline, so every sample sees the
// state of the previous one written back.

module lrx_burst_detect
  import lrx_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  chan_mask_t          i_enable,
    input  power_t              i_ramp_delta,
    input  power_t              i_squelch_open,
    input  power_t              i_squelch_close,
    input  logic         [15:0] i_squelch_hang,
    input  logic         [15:0] i_bridge_time,
    input  logic         [ 3:0] i_noise_shift,
    input  logic                i_valid,
    input  mf_sample_t          i_sample,
    input  chan_mask_t          i_frame_open,
    input  chan_event_t         i_release,
    output logic                o_burst_start_valid,
    output burst_start_t        o_burst_start,
    output chan_event_t         o_burst_event,
    output chan_mask_t          o_squelch_open
);

  localparam int SQUARE_W = 2 * MF_MANT_W;
  localparam int LEAD_W = $clog2(SQUARE_W);
  localparam int FRAC_W = 8;
  localparam int SUM4_W = POWER_W + 2;
  localparam int NOISE_FRAC_W = 16;
  localparam int NOISE_W = POWER_W + NOISE_FRAC_W;
  localparam int DIFF_W = NOISE_W + 1;
  localparam int SHIFT_W = 5;
  localparam int COUNT_W = 16;
  localparam int SEED_START = 64;
  localparam int WARMUP = 128;
  localparam int WARM_W = 8;
  localparam int SEED_SCALE = 10;
  localparam int SLOW_EXTRA_SHIFT = 4;
  localparam int CALM_SAMPLES = 16;
  localparam int CALM_W = $clog2(CALM_SAMPLES + 1);
  localparam int PIPE_STAGES = 7;
  localparam logic [POWER_W-1:0] MAX_POWER = POWER_W'(256 * 45 + 255);

  typedef logic [WARM_W-1:0] warm_count_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [NOISE_W-1:0] noise_t;
  typedef logic [CALM_W-1:0] calm_t;

  typedef enum logic {
    NOISE_HOLD,
    NOISE_STEP
  } noise_mode_e;

  // Stage 1: input
  logic                             s1_valid_r;
  chan_t                            s1_channel_r;
  period_t                          s1_period_r;
  exponent_t                        s1_exponent_r;
  logic signed [     MF_MANT_W-1:0] s1_i_r;
  logic signed [     MF_MANT_W-1:0] s1_q_r;

  // Stage 2: squares
  logic                             s2_valid_r;
  chan_t                            s2_channel_r;
  period_t                          s2_period_r;
  exponent_t                        s2_exponent_r;
  logic        [      SQUARE_W-1:0] s2_ii_r;
  logic        [      SQUARE_W-1:0] s2_qq_r;

  // Stage 3: sum of squares
  logic                             s3_valid_r;
  chan_t                            s3_channel_r;
  period_t                          s3_period_r;
  exponent_t                        s3_exponent_r;
  logic        [      SQUARE_W-1:0] s3_power_r;

  // Stage 4: leading one
  logic                             s4_valid_r;
  chan_t                            s4_channel_r;
  period_t                          s4_period_r;
  exponent_t                        s4_exponent_r;
  logic        [      SQUARE_W-1:0] s4_power_r;
  logic        [        LEAD_W-1:0] s4_lead_r;
  logic                             s4_nonzero_r;
  logic        [        LEAD_W-1:0] lead_nxt;

  // Stage 5: log power
  logic                             s5_valid_r;
  chan_t                            s5_channel_r;
  period_t                          s5_period_r;
  power_t                           s5_log_r;
  power_t                           log_nxt;
  logic        [        FRAC_W-1:0] frac_nxt;
  logic        [POWER_W-FRAC_W-1:0] log_int;

  // Stage 6: short-term average
  logic                             s6_valid_r;
  chan_t                            s6_channel_r;
  period_t                          s6_period_r;
  power_t                           s6_log_r;
  power_t                           s6_short_r;
  logic        [        SUM4_W-1:0] sum4;

  // Stage 7: noise floor update
  logic                             s7_valid_r;
  chan_t                            s7_channel_r;
  noise_mode_e                      s7_mode_r;
  logic signed [        DIFF_W-1:0] s7_diff_r;
  logic        [       SHIFT_W-1:0] s7_shift_r;

  // Per-channel state
  power_t                           history_r         [NUM_CHANNELS] [3];
  noise_t                           noise_r           [NUM_CHANNELS];
  warm_count_t                      warm_r            [NUM_CHANNELS];
  chan_mask_t                       squelch_r;
  count_t                           below_r           [NUM_CHANNELS];
  count_t                           quiet_r           [NUM_CHANNELS];
  chan_mask_t                       armed_r;
  calm_t                            calm_r            [NUM_CHANNELS];
  chan_mask_t                       release_pending_r;
  chan_mask_t                       release_frame_r;
  chan_mask_t                       frame_seen_r;
  chan_mask_t                       after_frame_r;

  // Stage 7 decisions for the channel in stage 6
  warm_count_t                      warm_now;
  logic                             warm;
  logic                             seeding;
  logic                             floor_seeded;
  power_t                           floor_now;
  logic        [         POWER_W:0] threshold;
  logic                             above;
  logic        [         POWER_W:0] calm_level;
  logic                             low;
  logic                             primed;
  calm_t                            calm_nxt;
  logic                             squelch_nxt;
  count_t                           below_nxt;
  count_t                           quiet_nxt;
  logic                             fire;
  logic                             arm_rule;
  logic                             armed_nxt;
  noise_mode_e                      mode_nxt;
  logic        [       SHIFT_W-1:0] shift_nxt;
  logic signed [        DIFF_W-1:0] diff_nxt;
  noise_t                           target;
  noise_t                           seed_step;
  count_t                           hang_limit;
  count_t                           bridge_limit;
  logic                             s6_accept;
  logic                             s7_accept;
  logic                             release_used;
  logic                             frame_release;
  chan_mask_t                       release_hit;
  chan_mask_t                       frame_seen;
  logic                             after_frame_now;
  logic                             after_frame_nxt;

  // Input and squares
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
      s1_valid_r <= i_valid && i_enable[i_sample.channel];
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_channel_r  <= i_sample.channel;
    s1_period_r   <= i_sample.period;
    s1_exponent_r <= i_sample.exponent;
    s1_i_r        <= i_sample.i;
    s1_q_r        <= i_sample.q;

    s2_channel_r  <= s1_channel_r;
    s2_period_r   <= s1_period_r;
    s2_exponent_r <= s1_exponent_r;
    s2_ii_r       <= SQUARE_W'(s1_i_r * s1_i_r);
    s2_qq_r       <= SQUARE_W'(s1_q_r * s1_q_r);

    s3_channel_r  <= s2_channel_r;
    s3_period_r   <= s2_period_r;
    s3_exponent_r <= s2_exponent_r;
    s3_power_r    <= s2_ii_r + s2_qq_r;

    s4_channel_r  <= s3_channel_r;
    s4_period_r   <= s3_period_r;
    s4_exponent_r <= s3_exponent_r;
    s4_power_r    <= s3_power_r;
    s4_lead_r     <= lead_nxt;
    s4_nonzero_r  <= s3_power_r != '0;

    s5_channel_r  <= s4_channel_r;
    s5_period_r   <= s4_period_r;
    s5_log_r      <= log_nxt;

    s6_channel_r  <= s5_channel_r;
    s6_period_r   <= s5_period_r;
    s6_log_r      <= s5_log_r;
    s6_short_r    <= POWER_W'(sum4 >> 2);
  end

  // Leading one
  always_comb begin
    lead_nxt = '0;
    for (int bit_index = 0; bit_index < SQUARE_W; bit_index++) begin
      if (s3_power_r[bit_index]) begin
        lead_nxt = LEAD_W'(bit_index);
      end
    end
  end

  // Log power: integer part from the leading one, eight bits below it as fraction
  assign frac_nxt = FRAC_W'({s4_power_r, FRAC_W'(0)} >> s4_lead_r);
  assign log_int = (POWER_W - FRAC_W)'(s4_lead_r) + (POWER_W - FRAC_W)'({s4_exponent_r, 1'b0});
  assign log_nxt = s4_nonzero_r ? {log_int, frac_nxt} : '0;

  // Short-term average over the last four samples
  assign sum4 = SUM4_W'(s5_log_r) + SUM4_W'(history_r[s5_channel_r][0])
                + SUM4_W'(history_r[s5_channel_r][1]) + SUM4_W'(history_r[s5_channel_r][2]);

  // Squelch, ramp and arming
  assign s6_accept = s6_valid_r && i_enable[s6_channel_r];
  assign warm_now = warm_r[s6_channel_r];
  assign warm = warm_now == WARM_W'(WARMUP);
  assign seeding = warm_now >= WARM_W'(SEED_START) && !warm;
  assign floor_now = noise_r[s6_channel_r][NOISE_W-1-:POWER_W];
  assign threshold = {1'b0, floor_now} + {1'b0, i_ramp_delta};
  assign above = warm && ({1'b0, s6_short_r} > threshold);
  assign calm_level = {1'b0, floor_now} + {2'b0, i_ramp_delta[POWER_W-1:1]};
  assign low = {1'b0, s6_short_r} <= calm_level;
  assign hang_limit = (i_squelch_hang == '0) ? count_t'(1) : i_squelch_hang;
  assign bridge_limit = (i_bridge_time == '0) ? count_t'(1) : i_bridge_time;

  always_comb begin
    squelch_nxt = squelch_r[s6_channel_r];
    below_nxt   = below_r[s6_channel_r];
    if (!squelch_r[s6_channel_r]) begin
      if (s6_short_r >= i_squelch_open) begin
        squelch_nxt = 1'b1;
        below_nxt   = '0;
      end
    end else if (s6_short_r < i_squelch_close) begin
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

  assign release_used = release_pending_r[s6_channel_r];
  assign frame_release = release_used && release_frame_r[s6_channel_r];
  assign after_frame_now = after_frame_r[s6_channel_r] || frame_release;
  assign after_frame_nxt = after_frame_now && above && !fire;
  assign primed = calm_r[s6_channel_r] == calm_t'(CALM_SAMPLES);
  assign fire = armed_r[s6_channel_r] && above && primed;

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
    end else if (above) begin
      calm_nxt = '0;
    end else if (after_frame_now) begin
      calm_nxt = calm_t'(CALM_SAMPLES);
    end else if (low) begin
      calm_nxt = primed ? calm_r[s6_channel_r] : calm_r[s6_channel_r] + 1'b1;
    end else if (!primed) begin
      calm_nxt = '0;
    end
  end

  always_comb begin
    if (!i_frame_open[s6_channel_r]) begin
      arm_rule = !squelch_nxt || release_used;
    end else begin
      arm_rule = quiet_nxt >= bridge_limit;
    end
    armed_nxt = !fire && (armed_r[s6_channel_r] || (warm && arm_rule));
  end

  // Noise floor step
  // The seed sums the log powers of samples 64 to 127 scaled by 2**10, so the
  // floor holds their exact mean once they are in. Earlier samples still carry
  // the empty matched filter history and the front end's start-up zeros.
  assign target    = {s6_short_r, NOISE_FRAC_W'(0)};
  assign seed_step = noise_t'({s6_log_r, SEED_SCALE'(0)});
  assign floor_seeded = warm && !squelch_nxt;

  always_comb begin
    mode_nxt  = NOISE_HOLD;
    diff_nxt  = $signed({1'b0, target}) - $signed({1'b0, noise_r[s6_channel_r]});
    shift_nxt = SHIFT_W'(i_noise_shift);
    if (seeding) begin
      mode_nxt  = NOISE_STEP;
      diff_nxt  = $signed({1'b0, seed_step});
      shift_nxt = '0;
    end else if (floor_seeded) begin
      mode_nxt = NOISE_STEP;
    end
    if (above) begin
      shift_nxt = shift_nxt + SHIFT_W'(SLOW_EXTRA_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    s7_channel_r <= s6_channel_r;
    s7_mode_r    <= mode_nxt;
    s7_diff_r    <= diff_nxt;
    s7_shift_r   <= shift_nxt;
  end

  assign s7_accept = s7_valid_r && i_enable[s7_channel_r];

  // Release pulses and frame activity per channel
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
      release_pending_r <= '0;
      release_frame_r   <= '0;
      frame_seen_r      <= '0;
      after_frame_r     <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        history_r[channel] <= '{default: '0};
        noise_r[channel]   <= '0;
        warm_r[channel]    <= '0;
        below_r[channel]   <= '0;
        quiet_r[channel]   <= '0;
        calm_r[channel]    <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          squelch_r[channel]         <= 1'b0;
          armed_r[channel]           <= 1'b0;
          release_pending_r[channel] <= 1'b0;
          release_frame_r[channel]   <= 1'b0;
          frame_seen_r[channel]      <= 1'b0;
          after_frame_r[channel]     <= 1'b0;
          history_r[channel]         <= '{default: '0};
          noise_r[channel]           <= '0;
          warm_r[channel]            <= '0;
          below_r[channel]           <= '0;
          quiet_r[channel]           <= '0;
          calm_r[channel]            <= '0;
        end else begin
          if (s6_accept && s6_channel_r == chan_t'(channel)) begin
            history_r[channel][0] <= s6_log_r;
            history_r[channel][1] <= history_r[channel][0];
            history_r[channel][2] <= history_r[channel][1];
            warm_r[channel] <= (warm_r[channel] == WARM_W'(WARMUP)) ? warm_r[channel]
                                                                    : warm_r[channel] + 1'b1;
            squelch_r[channel] <= squelch_nxt;
            below_r[channel] <= below_nxt;
            quiet_r[channel] <= quiet_nxt;
            armed_r[channel] <= armed_nxt;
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
          if (s7_accept && s7_channel_r == chan_t'(channel) && s7_mode_r == NOISE_STEP) begin
            noise_r[channel] <= noise_r[channel] + NOISE_W'(s7_diff_r >>> s7_shift_r);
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
    o_burst_start.power   <= s6_short_r;
  end

  assign o_burst_event.valid = o_burst_start_valid;
  assign o_burst_event.channel = o_burst_start.channel;
  assign o_squelch_open = squelch_r & i_enable;

`ifndef SYNTHESIS
  logic [PIPE_STAGES-1:0] in_flight;
  assign in_flight = {
    s1_valid_r, s2_valid_r, s3_valid_r, s4_valid_r, s5_valid_r, s6_valid_r, s7_valid_r
  };

  spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> in_flight == '0)
  else $error("lrx_burst_detect: sample arrived while another is in the pipeline");

  calm_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_valid_r |-> calm_r[s6_channel_r] <= calm_t'(CALM_SAMPLES))
  else $error("lrx_burst_detect: calm count out of range");

  fire_after_calm_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_accept && fire |-> primed && calm_nxt == '0)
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

  floor_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_valid_r |-> floor_now <= MAX_POWER)
  else $error("lrx_burst_detect: noise floor out of range");

  floor_unseeded_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s6_accept && warm_now <= WARM_W'(SEED_START) |-> noise_r[s6_channel_r] == '0)
  else $error("lrx_burst_detect: noise floor moved before its seed");

  log_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s5_valid_r |-> s5_log_r <= MAX_POWER)
  else $error("lrx_burst_detect: log power out of range");
`endif

endmodule
