// Oerder-Meyr timing estimator. Each written sample adds the symbol-rate DFT
// term of its squared magnitude to its channel's window sums and removes the
// term of the sample it overwrites once the window holds 128 samples. From the
// 96th sample after a burst start on, every sample sends the normalized sums
// to the CORDIC, whose angle gives the timing. The 96th gives the acquisition.

module lrx_timing_estimator
  import lrx_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  chan_mask_t                  i_enable,
    input  logic                        i_valid,
    input  mf_sample_t                  i_sample,
    input  logic                        i_clear,
    input  exponent_t                   i_old_exponent,
    input  logic signed [MF_MANT_W-1:0] i_old_i,
    input  logic signed [MF_MANT_W-1:0] i_old_q,
    output logic                        o_valid,
    output logic                        o_acquired,
    output chan_t                       o_channel,
    output period_t                     o_period,
    output timing_t                     o_timing
);

  localparam int SQUARE_W = 2 * MF_MANT_W;
  localparam int POWER_SUM_W = SQUARE_W;
  localparam int TERM_SHIFT = 4;
  localparam int TERM_W = POWER_SUM_W + 2 * 7 - TERM_SHIFT;
  localparam int DIFF_W = TERM_W + 1;
  localparam int SUM_W = 48;
  localparam int CORDIC_W = 18;
  localparam int WINDOW = 128;
  localparam int FILL_W = 8;
  localparam int ACQ_SAMPLES = 96;
  localparam int ACQ_W = 7;
  localparam int SHIFT_W = 6;
  localparam int TAG_W = 1 + CHAN_W + PERIOD_W;

  typedef logic [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [ACQ_W-1:0] acq_t;

  // Stage 1: registered samples
  logic                          s1_valid_r;
  chan_t                         s1_channel_r;
  period_t                       s1_period_r;
  logic                          s1_clear_r;
  exponent_t                     s1_new_exp_r;
  exponent_t                     s1_old_exp_r;
  logic signed [  MF_MANT_W-1:0] s1_new_i_r;
  logic signed [  MF_MANT_W-1:0] s1_new_q_r;
  logic signed [  MF_MANT_W-1:0] s1_old_i_r;
  logic signed [  MF_MANT_W-1:0] s1_old_q_r;

  // Stage 2: squares
  logic                          s2_valid_r;
  chan_t                         s2_channel_r;
  period_t                       s2_period_r;
  logic                          s2_clear_r;
  exponent_t                     s2_new_exp_r;
  exponent_t                     s2_old_exp_r;
  logic        [   SQUARE_W-1:0] s2_new_square_r  [           2];
  logic        [   SQUARE_W-1:0] s2_old_square_r  [           2];

  // Stage 3: power sums
  logic                          s3_valid_r;
  chan_t                         s3_channel_r;
  period_t                       s3_period_r;
  logic                          s3_clear_r;
  exponent_t                     s3_new_exp_r;
  exponent_t                     s3_old_exp_r;
  logic        [POWER_SUM_W-1:0] s3_new_power_r;
  logic        [POWER_SUM_W-1:0] s3_old_power_r;

  // Stage 4: terms
  logic                          s4_valid_r;
  chan_t                         s4_channel_r;
  period_t                       s4_period_r;
  logic                          s4_clear_r;
  term_t                         s4_new_term_r;
  term_t                         s4_old_term_r;

  // Stage 5: window difference
  logic                          s5_valid_r;
  chan_t                         s5_channel_r;
  period_t                       s5_period_r;
  logic                          s5_clear_r;
  logic                          s5_launch_r;
  logic                          s5_first_r;
  logic signed [     DIFF_W-1:0] s5_diff_r;

  // Stage 6: normalization shift
  logic                          s6_valid_r;
  sum_t                          s6_re_r;
  sum_t                          s6_im_r;
  logic        [    SHIFT_W-1:0] s6_shift_r;
  chan_t                         s6_channel_r;
  period_t                       s6_period_r;
  logic                          s6_first_r;

  // Stage 7: CORDIC input
  logic                          s7_valid_r;
  logic signed [   CORDIC_W-1:0] s7_x_r;
  logic signed [   CORDIC_W-1:0] s7_y_r;
  chan_t                         s7_channel_r;
  period_t                       s7_period_r;
  logic                          s7_first_r;

  // Per-channel state
  fill_t                         fill_r           [NUM_CHANNELS];
  acq_t                          acq_count_r      [NUM_CHANNELS];
  chan_mask_t                    acquire_r;
  sum_t                          re_r             [NUM_CHANNELS];
  sum_t                          im_r             [NUM_CHANNELS];

  logic                          s4_accept;
  logic                          s5_accept;
  logic                          use_old;
  fill_t                         fill_nxt;
  acq_t                          acq_nxt;
  logic                          acquire_nxt;
  logic                          launch_nxt;
  sum_t                          diff_ext;
  sum_t                          re_base;
  sum_t                          im_base;
  sum_t                          re_nxt;
  sum_t                          im_nxt;
  logic        [    SHIFT_W-1:0] re_redundant;
  logic        [    SHIFT_W-1:0] im_redundant;
  logic signed [   CORDIC_W-1:0] x_nxt;
  logic signed [   CORDIC_W-1:0] y_nxt;
  logic signed [    ANGLE_W-1:0] cordic_angle;
  // Only the angle is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     CORDIC_W:0] cordic_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      TAG_W-1:0] cordic_tag;
  logic                          cordic_valid;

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
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_accept;
      s6_valid_r <= s5_accept && s5_launch_r;
      s7_valid_r <= s6_valid_r;
    end
  end

  // Squares, power sums and terms
  always_ff @(posedge i_clk) begin
    s1_channel_r       <= i_sample.channel;
    s1_period_r        <= i_sample.period;
    s1_clear_r         <= i_clear;
    s1_new_exp_r       <= i_sample.exponent;
    s1_old_exp_r       <= i_old_exponent;
    s1_new_i_r         <= i_sample.i;
    s1_new_q_r         <= i_sample.q;
    s1_old_i_r         <= i_old_i;
    s1_old_q_r         <= i_old_q;

    s2_channel_r       <= s1_channel_r;
    s2_period_r        <= s1_period_r;
    s2_clear_r         <= s1_clear_r;
    s2_new_exp_r       <= s1_new_exp_r;
    s2_old_exp_r       <= s1_old_exp_r;
    s2_new_square_r[0] <= SQUARE_W'(s1_new_i_r * s1_new_i_r);
    s2_new_square_r[1] <= SQUARE_W'(s1_new_q_r * s1_new_q_r);
    s2_old_square_r[0] <= SQUARE_W'(s1_old_i_r * s1_old_i_r);
    s2_old_square_r[1] <= SQUARE_W'(s1_old_q_r * s1_old_q_r);

    s3_channel_r       <= s2_channel_r;
    s3_period_r        <= s2_period_r;
    s3_clear_r         <= s2_clear_r;
    s3_new_exp_r       <= s2_new_exp_r;
    s3_old_exp_r       <= s2_old_exp_r;
    s3_new_power_r     <= s2_new_square_r[0] + s2_new_square_r[1];
    s3_old_power_r     <= s2_old_square_r[0] + s2_old_square_r[1];

    s4_channel_r       <= s3_channel_r;
    s4_period_r        <= s3_period_r;
    s4_clear_r         <= s3_clear_r;
    s4_new_term_r      <= TERM_W'(({14'd0, s3_new_power_r} << {s3_new_exp_r, 1'b0}) >> TERM_SHIFT);
    s4_old_term_r      <= TERM_W'(({14'd0, s3_old_power_r} << {s3_old_exp_r, 1'b0}) >> TERM_SHIFT);
  end

  // Window difference, fill and acquisition count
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
    s5_period_r <= s4_period_r;
    s5_clear_r <= s4_clear_r;
    s5_launch_r <= launch_nxt;
    s5_first_r <= acq_count_r[s4_channel_r] != ACQ_W'(ACQ_SAMPLES) || s4_clear_r;
    s5_diff_r <= $signed({1'b0, s4_new_term_r}) - (use_old ? $signed({1'b0, s4_old_term_r}) : '0);
  end

  // Window sum update, coefficient (-j)**phase
  assign s5_accept = s5_valid_r && i_enable[s5_channel_r];
  assign diff_ext  = SUM_W'(s5_diff_r);
  assign re_base   = s5_clear_r ? '0 : re_r[s5_channel_r];
  assign im_base   = s5_clear_r ? '0 : im_r[s5_channel_r];

  always_comb begin
    re_nxt = re_base;
    im_nxt = im_base;
    unique case (s5_period_r[1:0])
      2'd0: re_nxt = re_base + diff_ext;
      2'd1: im_nxt = im_base - diff_ext;
      2'd2: re_nxt = re_base - diff_ext;
      default: im_nxt = im_base + diff_ext;
    endcase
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

  // Normalization: shift both sums by their common redundant sign bits
  function automatic logic [SHIFT_W-1:0] redundant_signs(sum_t value);
    logic [SHIFT_W-1:0] count;
    logic               done;
    count = '0;
    done  = 1'b0;
    for (int bit_index = SUM_W - 2; bit_index >= 0; bit_index--) begin
      if (!done && value[bit_index] == value[SUM_W-1]) begin
        count = count + 1'b1;
      end else begin
        done = 1'b1;
      end
    end
    return count;
  endfunction

  assign re_redundant = redundant_signs(re_nxt);
  assign im_redundant = redundant_signs(im_nxt);

  always_ff @(posedge i_clk) begin
    s6_re_r      <= re_nxt;
    s6_im_r      <= im_nxt;
    s6_shift_r   <= (re_redundant < im_redundant) ? re_redundant : im_redundant;
    s6_channel_r <= s5_channel_r;
    s6_period_r  <= s5_period_r;
    s6_first_r   <= s5_first_r;
  end

  assign x_nxt = CORDIC_W'((s6_re_r <<< s6_shift_r) >>> (SUM_W - CORDIC_W));
  assign y_nxt = CORDIC_W'((s6_im_r <<< s6_shift_r) >>> (SUM_W - CORDIC_W));

  always_ff @(posedge i_clk) begin
    s7_x_r       <= x_nxt;
    s7_y_r       <= y_nxt;
    s7_channel_r <= s6_channel_r;
    s7_period_r  <= s6_period_r;
    s7_first_r   <= s6_first_r;
  end

  lrx_cordic #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .TAG_W  (TAG_W)
  ) u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hold     (1'b0),
      .i_valid    (s7_valid_r),
      .i_x        (s7_x_r),
      .i_y        (s7_y_r),
      .i_tag      ({s7_first_r, s7_channel_r, s7_period_r}),
      .o_valid    (cordic_valid),
      .o_angle    (cordic_angle),
      .o_magnitude(cordic_magnitude),
      .o_tag      (cordic_tag)
  );

  // Timing is the negated angle
  assign o_valid = cordic_valid;
  assign o_acquired = cordic_tag[TAG_W-1];
  assign o_channel = cordic_tag[PERIOD_W+:CHAN_W];
  assign o_period = cordic_tag[PERIOD_W-1:0];
  assign o_timing = timing_t'(-cordic_angle);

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
`endif

endmodule
