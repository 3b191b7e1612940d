// Oerder-Meyr timing estimator for both antennas. Each written sample adds the
// symbol-rate DFT term of each lane's squared magnitude to that antenna's own
// window sums and removes the term of the word it overwrites once the window
// holds 128 samples. From the 96th sample after a burst start on, every sample
// combines the two antennas' sums with the burst's weights and sends them,
// normalized, to the CORDIC, whose angle gives the timing.

module lrx_timing_estimator
  import lrx_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  chan_mask_t                    i_enable,
    input  logic                          i_valid,
    input  mf_sample_t                    i_sample,
    input  logic                          i_clear,
    input  weights_t                      i_weights,
    input  mf_lane_t   [NUM_ANTENNAS-1:0] i_old_lane,
    output logic                          o_valid,
    output logic                          o_acquired,
    output chan_mask_t                    o_acquiring,
    output chan_t                         o_channel,
    output period_t                       o_period,
    output timing_t                       o_timing
);

  localparam int SQUARE_W = 2 * MF_MANT_W;
  localparam int POWER_SUM_W = SQUARE_W;
  localparam int TERM_SHIFT = 4;
  localparam int EXP_MAX = (1 << EXP_W) - 1;
  localparam int TERM_W = POWER_SUM_W + 2 * EXP_MAX - TERM_SHIFT;
  localparam int DIFF_W = TERM_W + 1;
  localparam int SUM_W = 48;
  localparam int COMBINED_W = SUM_W + 1;
  localparam int CORDIC_W = 18;
  localparam int WINDOW = 128;
  localparam int FILL_W = 8;
  localparam int ACQ_SAMPLES = 96;
  localparam int ACQ_W = 7;
  localparam int SHIFT_W = 6;
  localparam int TAG_W = 1 + CHAN_W + PERIOD_W;

  typedef logic [TERM_W-1:0] term_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [COMBINED_W-1:0] combined_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [ACQ_W-1:0] acq_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic [POWER_SUM_W-1:0] power_sum_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // Stage 1: registered samples
  logic                                s1_valid_r;
  chan_t                               s1_channel_r;
  period_t                             s1_period_r;
  logic                                s1_clear_r;
  weights_t                            s1_weights_r;
  mf_lane_t    [NUM_ANTENNAS-1:0]      s1_new_r;
  mf_lane_t    [NUM_ANTENNAS-1:0]      s1_old_r;

  // Stage 2: squares
  logic                                s2_valid_r;
  chan_t                               s2_channel_r;
  period_t                             s2_period_r;
  logic                                s2_clear_r;
  weights_t                            s2_weights_r;
  exponent_t   [NUM_ANTENNAS-1:0]      s2_new_exp_r;
  exponent_t   [NUM_ANTENNAS-1:0]      s2_old_exp_r;
  square_t     [NUM_ANTENNAS-1:0][1:0] s2_new_square_r;
  square_t     [NUM_ANTENNAS-1:0][1:0] s2_old_square_r;

  // Stage 3: power sums
  logic                                s3_valid_r;
  chan_t                               s3_channel_r;
  period_t                             s3_period_r;
  logic                                s3_clear_r;
  weights_t                            s3_weights_r;
  exponent_t   [NUM_ANTENNAS-1:0]      s3_new_exp_r;
  exponent_t   [NUM_ANTENNAS-1:0]      s3_old_exp_r;
  power_sum_t  [NUM_ANTENNAS-1:0]      s3_new_power_r;
  power_sum_t  [NUM_ANTENNAS-1:0]      s3_old_power_r;

  // Stage 4: terms
  logic                                s4_valid_r;
  chan_t                               s4_channel_r;
  period_t                             s4_period_r;
  logic                                s4_clear_r;
  weights_t                            s4_weights_r;
  term_t       [NUM_ANTENNAS-1:0]      s4_new_term_r;
  term_t       [NUM_ANTENNAS-1:0]      s4_old_term_r;

  // Stage 5: window differences
  logic                                s5_valid_r;
  chan_t                               s5_channel_r;
  period_t                             s5_period_r;
  logic                                s5_clear_r;
  logic                                s5_launch_r;
  logic                                s5_first_r;
  weights_t                            s5_weights_r;
  diff_t       [NUM_ANTENNAS-1:0]      s5_diff_r;

  // Stage 6: each antenna's sums after the update
  logic                                s6_valid_r;
  sum_t        [NUM_ANTENNAS-1:0]      s6_re_r;
  sum_t        [NUM_ANTENNAS-1:0]      s6_im_r;
  weights_t                            s6_weights_r;
  chan_t                               s6_channel_r;
  period_t                             s6_period_r;
  logic                                s6_first_r;

  // Stage 7: combined sums and normalization shift
  logic                                s7_valid_r;
  combined_t                           s7_re_r;
  combined_t                           s7_im_r;
  shift_t                              s7_shift_r;
  chan_t                               s7_channel_r;
  period_t                             s7_period_r;
  logic                                s7_first_r;

  // Stage 8: CORDIC input
  logic                                s8_valid_r;
  logic signed [    CORDIC_W-1:0]      s8_x_r;
  logic signed [    CORDIC_W-1:0]      s8_y_r;
  chan_t                               s8_channel_r;
  period_t                             s8_period_r;
  logic                                s8_first_r;

  // Per-channel state
  fill_t                               fill_r           [NUM_CHANNELS];
  acq_t                                acq_count_r      [NUM_CHANNELS];
  chan_mask_t                          acquire_r;
  sum_t        [NUM_ANTENNAS-1:0]      re_r             [NUM_CHANNELS];
  sum_t        [NUM_ANTENNAS-1:0]      im_r             [NUM_CHANNELS];

  logic                                s4_accept;
  logic                                s5_accept;
  logic                                use_old;
  fill_t                               fill_nxt;
  acq_t                                acq_nxt;
  logic                                acquire_nxt;
  logic                                launch_nxt;
  sum_t        [NUM_ANTENNAS-1:0]      re_nxt;
  sum_t        [NUM_ANTENNAS-1:0]      im_nxt;
  combined_t   [NUM_ANTENNAS-1:0]      re_part;
  combined_t   [NUM_ANTENNAS-1:0]      im_part;
  combined_t                           re_combined;
  combined_t                           im_combined;
  shift_t                              re_redundant;
  shift_t                              im_redundant;
  logic signed [    CORDIC_W-1:0]      x_nxt;
  logic signed [    CORDIC_W-1:0]      y_nxt;
  logic signed [     ANGLE_W-1:0]      cordic_angle;
  // Only the angle is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [      CORDIC_W:0]      cordic_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       TAG_W-1:0]      cordic_tag;
  logic                                cordic_valid;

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
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_accept;
      s6_valid_r <= s5_accept && s5_launch_r;
      s7_valid_r <= s6_valid_r;
      s8_valid_r <= s7_valid_r;
    end
  end

  // Squares, power sums and terms, one lane per antenna
  always_ff @(posedge i_clk) begin
    s1_channel_r <= i_sample.channel;
    s1_period_r  <= i_sample.period;
    s1_clear_r   <= i_clear;
    s1_weights_r <= i_weights;
    s1_new_r     <= i_sample.lane;
    s1_old_r     <= i_old_lane;

    s2_channel_r <= s1_channel_r;
    s2_period_r  <= s1_period_r;
    s2_clear_r   <= s1_clear_r;
    s2_weights_r <= s1_weights_r;

    s3_channel_r <= s2_channel_r;
    s3_period_r  <= s2_period_r;
    s3_clear_r   <= s2_clear_r;
    s3_weights_r <= s2_weights_r;

    s4_channel_r <= s3_channel_r;
    s4_period_r  <= s3_period_r;
    s4_clear_r   <= s3_clear_r;
    s4_weights_r <= s3_weights_r;

    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      s2_new_exp_r[antenna] <= s1_new_r[antenna].exponent;
      s2_old_exp_r[antenna] <= s1_old_r[antenna].exponent;
      s2_new_square_r[antenna][0] <= SQUARE_W'(s1_new_r[antenna].i * s1_new_r[antenna].i);
      s2_new_square_r[antenna][1] <= SQUARE_W'(s1_new_r[antenna].q * s1_new_r[antenna].q);
      s2_old_square_r[antenna][0] <= SQUARE_W'(s1_old_r[antenna].i * s1_old_r[antenna].i);
      s2_old_square_r[antenna][1] <= SQUARE_W'(s1_old_r[antenna].q * s1_old_r[antenna].q);

      s3_new_exp_r[antenna] <= s2_new_exp_r[antenna];
      s3_old_exp_r[antenna] <= s2_old_exp_r[antenna];
      s3_new_power_r[antenna] <= s2_new_square_r[antenna][0] + s2_new_square_r[antenna][1];
      s3_old_power_r[antenna] <= s2_old_square_r[antenna][0] + s2_old_square_r[antenna][1];

      s4_new_term_r[antenna] <= TERM_W'(({14'd0, s3_new_power_r[antenna]}
                                         << {s3_new_exp_r[antenna], 1'b0}) >> TERM_SHIFT);
      s4_old_term_r[antenna] <= TERM_W'(({14'd0, s3_old_power_r[antenna]}
                                         << {s3_old_exp_r[antenna], 1'b0}) >> TERM_SHIFT);
    end
  end

  // Window difference, fill and acquisition count, common to both antennas
  assign s4_accept = s4_valid_r && i_enable[s4_channel_r];
  assign use_old   = !s4_clear_r && fill_r[s4_channel_r] == FILL_W'(WINDOW);

  always_comb begin
    fill_nxt    = fill_r[s4_channel_r];
    acq_nxt     = acq_count_r[s4_channel_r];
    acquire_nxt = acquire_r[s4_channel_r];
    launch_nxt  = 1'b0;
    if (s4_clear_r) begin
      fill_nxt    = FILL_W'(1);
      acq_nxt     = ACQ_W'(1);
      acquire_nxt = 1'b1;
    end else begin
      if (!use_old) begin
        fill_nxt = fill_r[s4_channel_r] + 1'b1;
      end
      if (acquire_r[s4_channel_r] && acq_count_r[s4_channel_r] != ACQ_W'(ACQ_SAMPLES)) begin
        acq_nxt = acq_count_r[s4_channel_r] + 1'b1;
      end
    end
    if (acquire_nxt && acq_nxt == ACQ_W'(ACQ_SAMPLES)) begin
      launch_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_channel_r <= s4_channel_r;
    s5_period_r  <= s4_period_r;
    s5_clear_r   <= s4_clear_r;
    s5_weights_r <= s4_weights_r;
    s5_launch_r  <= launch_nxt;
    s5_first_r   <= acq_count_r[s4_channel_r] != ACQ_W'(ACQ_SAMPLES) || s4_clear_r;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      s5_diff_r[antenna] <= $signed({1'b0, s4_new_term_r[antenna]}) -
          (use_old ? $signed({1'b0, s4_old_term_r[antenna]}) : '0);
    end
  end

  // Window sum update, coefficient (-j)**phase
  assign s5_accept = s5_valid_r && i_enable[s5_channel_r];

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      sum_t re_base;
      sum_t im_base;
      sum_t diff;
      re_base         = s5_clear_r ? '0 : re_r[s5_channel_r][antenna];
      im_base         = s5_clear_r ? '0 : im_r[s5_channel_r][antenna];
      diff            = SUM_W'(s5_diff_r[antenna]);
      re_nxt[antenna] = re_base;
      im_nxt[antenna] = im_base;
      unique case (s5_period_r[1:0])
        2'd0: re_nxt[antenna] = re_base + diff;
        2'd1: im_nxt[antenna] = im_base - diff;
        2'd2: re_nxt[antenna] = re_base - diff;
        default: im_nxt[antenna] = im_base + diff;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acquire_r <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        fill_r[channel]      <= '0;
        acq_count_r[channel] <= '0;
        re_r[channel]        <= '0;
        im_r[channel]        <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          acquire_r[channel]   <= 1'b0;
          fill_r[channel]      <= '0;
          acq_count_r[channel] <= '0;
          re_r[channel]        <= '0;
          im_r[channel]        <= '0;
        end else begin
          if (s4_accept && s4_channel_r == chan_t'(channel)) begin
            fill_r[channel]      <= fill_nxt;
            acq_count_r[channel] <= acq_nxt;
            acquire_r[channel]   <= acquire_nxt;
          end
          if (s5_accept && s5_channel_r == chan_t'(channel)) begin
            re_r[channel] <= re_nxt;
            im_r[channel] <= im_nxt;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s6_re_r      <= re_nxt;
    s6_im_r      <= im_nxt;
    s6_weights_r <= s5_weights_r;
    s6_channel_r <= s5_channel_r;
    s6_period_r  <= s5_period_r;
    s6_first_r   <= s5_first_r;
  end

  // Combine with the burst's weights
  function automatic combined_t weighted(sum_t value, logic in_mask, logic is_shifted,
                                         logic [WEIGHT_SHIFT_W-1:0] shift);
    combined_t extended;
    extended = COMBINED_W'(value);
    if (!in_mask) begin
      return '0;
    end
    return is_shifted ? extended >>> shift : extended;
  endfunction

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      logic is_shifted;
      is_shifted = s6_weights_r.shifted == antenna[0];
      re_part[antenna] =
          weighted(s6_re_r[antenna], s6_weights_r.mask[antenna], is_shifted, s6_weights_r.shift);
      im_part[antenna] =
          weighted(s6_im_r[antenna], s6_weights_r.mask[antenna], is_shifted, s6_weights_r.shift);
    end
  end

  assign re_combined = re_part[ANTENNA_A] + re_part[ANTENNA_B];
  assign im_combined = im_part[ANTENNA_A] + im_part[ANTENNA_B];

  // Normalization: shift both sums by their common redundant sign bits
  function automatic shift_t redundant_signs(combined_t value);
    shift_t count;
    logic   done;
    count = '0;
    done  = 1'b0;
    for (int bit_index = COMBINED_W - 2; bit_index >= 0; bit_index--) begin
      if (!done && value[bit_index] == value[COMBINED_W-1]) begin
        count = count + 1'b1;
      end else begin
        done = 1'b1;
      end
    end
    return count;
  endfunction

  assign re_redundant = redundant_signs(re_combined);
  assign im_redundant = redundant_signs(im_combined);

  always_ff @(posedge i_clk) begin
    s7_re_r      <= re_combined;
    s7_im_r      <= im_combined;
    s7_shift_r   <= (re_redundant < im_redundant) ? re_redundant : im_redundant;
    s7_channel_r <= s6_channel_r;
    s7_period_r  <= s6_period_r;
    s7_first_r   <= s6_first_r;
  end

  assign x_nxt = CORDIC_W'((s7_re_r <<< s7_shift_r) >>> (COMBINED_W - CORDIC_W));
  assign y_nxt = CORDIC_W'((s7_im_r <<< s7_shift_r) >>> (COMBINED_W - CORDIC_W));

  always_ff @(posedge i_clk) begin
    s8_x_r       <= x_nxt;
    s8_y_r       <= y_nxt;
    s8_channel_r <= s7_channel_r;
    s8_period_r  <= s7_period_r;
    s8_first_r   <= s7_first_r;
  end

  lrx_cordic #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .TAG_W  (TAG_W)
  ) u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hold     (1'b0),
      .i_valid    (s8_valid_r),
      .i_x        (s8_x_r),
      .i_y        (s8_y_r),
      .i_tag      ({s8_first_r, s8_channel_r, s8_period_r}),
      .o_valid    (cordic_valid),
      .o_angle    (cordic_angle),
      .o_magnitude(cordic_magnitude),
      .o_tag      (cordic_tag)
  );

  // Timing is the negated angle
  assign o_valid = cordic_valid;
  assign o_acquired = cordic_tag[TAG_W-1];

  // Channels between a window clear and the acquisition point
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      o_acquiring[channel] = acquire_r[channel] && acq_count_r[channel] != ACQ_W'(ACQ_SAMPLES);
    end
  end
  assign o_channel = cordic_tag[PERIOD_W+:CHAN_W];
  assign o_period  = cordic_tag[PERIOD_W-1:0];
  assign o_timing  = timing_t'(-cordic_angle);

`ifndef SYNTHESIS
  spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r
                   && !s5_valid_r)
  else $error("lrx_timing_estimator: sample arrived while another is in the pipeline");

  fill_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_valid_r |-> fill_r[s4_channel_r] <= FILL_W'(WINDOW))
  else $error("lrx_timing_estimator: fill count out of range");

  launch_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_accept && launch_nxt && acq_count_r[s4_channel_r] != ACQ_W'(ACQ_SAMPLES)
                   |-> fill_nxt == FILL_W'(ACQ_SAMPLES))
  else $error("lrx_timing_estimator: acquisition window is not 96 samples");

  // The weights of a window change only where a burst start clears it
  logic     [NUM_CHANNELS-1:0] window_seen_r;
  weights_t                    window_weights_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_seen_r <= '0;
    end else begin
      window_seen_r <= window_seen_r & i_enable;
      if (s4_accept) begin
        window_seen_r[s4_channel_r]    <= 1'b1;
        window_weights_r[s4_channel_r] <= s4_weights_r;
      end
    end
  end

  weights_fixed_in_window_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s4_accept && window_seen_r[s4_channel_r] && !s4_clear_r
                   |-> s4_weights_r == window_weights_r[s4_channel_r])
  else $error("lrx_timing_estimator: weights changed without a burst start");

  weights_never_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_valid_r |-> s6_weights_r.mask != '0)
  else $error("lrx_timing_estimator: estimate with no antenna in the mask");

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_antenna_checks
    // With this antenna out of the mask the combined sums are the other
    // antenna's own sums with its weight applied
    localparam int OTHER = NUM_ANTENNAS - 1 - antenna;

    combined_t other_re;
    combined_t other_im;
    int other_shift;

    assign other_shift = s6_weights_r.shifted == 1'(OTHER) ? int'(s6_weights_r.shift) : 0;
    assign other_re = COMBINED_W'(s6_re_r[OTHER]) >>> other_shift;
    assign other_im = COMBINED_W'(s6_im_r[OTHER]) >>> other_shift;

    outside_mask_adds_nothing_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s6_valid_r && !s6_weights_r.mask[antenna] && s6_weights_r.mask[OTHER]
                     |-> re_combined == other_re && im_combined == other_im)
    else $error("lrx_timing_estimator: antenna outside the mask reached the estimate");

    single_antenna_exact_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     s6_valid_r && s6_weights_r.mask == antenna_mask_t'(1 << antenna)
                     && s6_weights_r.shift == '0
                     |-> re_combined == COMBINED_W'(s6_re_r[antenna])
                     && im_combined == COMBINED_W'(s6_im_r[antenna]))
    else $error("lrx_timing_estimator: one antenna without a shift is not its own sums");
  end
`endif

endmodule
