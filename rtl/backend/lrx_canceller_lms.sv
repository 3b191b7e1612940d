// Leakage filter and LMS update of one antenna of the interference canceller.
// One complex multiplier serves both passes of a compute: first the leakage
// pass, tap times symbol for each ring candidate into the accumulator, then
// after the output and the error are formed the update pass, error times
// conjugate symbol for each candidate, shifted and added to its tap. A second
// complex multiplier rotates the leakage into the victim's frame and the
// error back into the source's frame. The unit above drives both passes on a
// fixed schedule and keeps the two antennas in lockstep.

module lrx_canceller_lms
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_leak_valid,
    input  logic      i_leak_first,
    input  logic      i_leak_last,
    input  tap_t      i_leak_tap,
    input  sym_lane_t i_leak_symbol,
    input  rotation_t i_cos,
    input  rotation_t i_sin,
    input  cf_lane_t  i_delayed,
    input  logic      i_cancel,
    input  logic      i_update_valid,
    input  sym_lane_t i_update_symbol,
    input  norm_t     i_update_norm,
    input  logic      i_update_enable,
    input  tap_t      i_update_tap,
    output logic      o_out_valid,
    output cf_lane_t  o_out,
    output logic      o_saturated,
    output logic      o_error_valid,
    output tap_t      o_tap
);

  localparam int MAX_EXP = 2 ** EXP_W - 1;
  localparam int PRODUCT_W = OPERAND_W + SYM_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int ACC_W = PRODUCT_W + 1 + MAX_EXP + $clog2(CANDIDATES);
  localparam int LEFT_MAX = MAX_EXP + CANCEL_NORM_UP;
  localparam int RIGHT_MAX = SUM_W - 2;
  localparam int SHIFT_W = ((NORM_W > $clog2(LEFT_MAX + 1)) ? NORM_W : $clog2(LEFT_MAX + 1)) + 1;
  localparam int WIDE_W = SUM_W + LEFT_MAX;
  localparam int DELTA_W = CANCEL_TAP_W + 2;
  localparam int NEW_TAP_W = CANCEL_TAP_W + 3;
  localparam int ERROR_IN_W = REMOVED_W + 1 + MAX_EXP;
  localparam int ROT_PRODUCT_W = ERROR_IN_W + ROTATION_W;
  localparam int ROT_SUM_W = ROT_PRODUCT_W + 1;
  localparam int ROT_OUT_W = ROT_SUM_W - ROTATION_SHIFT;
  localparam int LEAK_ROUND_W = ACC_W - LEAK_SHIFT + 1;
  localparam int DIFF_W = REMOVED_W + 1;
  localparam int HALF_W = DIFF_W;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [SYM_W-1:0] symbol_part_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [NEW_TAP_W-1:0] new_tap_t;
  typedef logic signed [LEAKAGE_W-1:0] leakage_t;
  typedef logic signed [ERROR_IN_W-1:0] rot_in_t;
  typedef logic signed [ROT_PRODUCT_W-1:0] rot_product_t;
  typedef logic signed [ROT_SUM_W-1:0] rot_sum_t;
  typedef logic signed [ROT_OUT_W-1:0] rot_out_t;
  typedef logic signed [REMOVED_W-1:0] removed_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [CF_MANT_W-1:0] mantissa_t;
  typedef logic signed [ERROR_W-1:0] error_t;

  localparam leakage_t LEAKAGE_MAX = LEAKAGE_W'(2 ** (LEAKAGE_W - 1) - 1);
  localparam leakage_t LEAKAGE_MIN = -LEAKAGE_MAX;
  localparam removed_t REMOVED_MAX = REMOVED_W'(2 ** (REMOVED_W - 1) - 1);
  localparam removed_t REMOVED_MIN = REMOVED_W'(-(2 ** (REMOVED_W - 1)));
  localparam mantissa_t MANTISSA_MAX = CF_MANT_W'(2 ** (CF_MANT_W - 1) - 1);
  localparam mantissa_t MANTISSA_MIN = CF_MANT_W'(-(2 ** (CF_MANT_W - 1)));
  localparam error_t ERROR_MAX = ERROR_W'(2 ** (ERROR_W - 1) - 1);
  localparam error_t ERROR_MIN = ERROR_W'(-(2 ** (ERROR_W - 1)));
  localparam tap_part_t TAP_MAX = CANCEL_TAP_W'(2 ** (CANCEL_TAP_W - 1) - 1);
  localparam tap_part_t TAP_MIN = CANCEL_TAP_W'(-(2 ** (CANCEL_TAP_W - 1)));
  localparam delta_t DELTA_MAX = DELTA_W'(2 ** (DELTA_W - 1) - 1);
  localparam delta_t DELTA_MIN = DELTA_W'(-(2 ** (DELTA_W - 1)));
  localparam acc_t LEAK_HALF = ACC_W'(1) <<< (LEAK_SHIFT - 1);
  localparam rot_sum_t ROTATION_HALF = ROT_SUM_W'(1) <<< (ROTATION_SHIFT - 1);

  function automatic leakage_t clamp_leakage(input logic signed [LEAK_ROUND_W-1:0] value);
    if (value > LEAK_ROUND_W'(LEAKAGE_MAX)) return LEAKAGE_MAX;
    if (value < LEAK_ROUND_W'(LEAKAGE_MIN)) return LEAKAGE_MIN;
    return LEAKAGE_W'(value);
  endfunction

  function automatic removed_t clamp_removed(input rot_out_t value);
    if (value > ROT_OUT_W'(REMOVED_MAX)) return REMOVED_MAX;
    if (value < ROT_OUT_W'(REMOVED_MIN)) return REMOVED_MIN;
    return REMOVED_W'(value);
  endfunction

  function automatic mantissa_t clamp_mantissa(input diff_t value);
    if (value > DIFF_W'(MANTISSA_MAX)) return MANTISSA_MAX;
    if (value < DIFF_W'(MANTISSA_MIN)) return MANTISSA_MIN;
    return CF_MANT_W'(value);
  endfunction

  function automatic error_t clamp_error(input rot_out_t value);
    if (value > ROT_OUT_W'(ERROR_MAX)) return ERROR_MAX;
    if (value < ROT_OUT_W'(ERROR_MIN)) return ERROR_MIN;
    return ERROR_W'(value);
  endfunction

  function automatic delta_t clamp_delta(input wide_t value);
    if (value > WIDE_W'(DELTA_MAX)) return DELTA_MAX;
    if (value < WIDE_W'(DELTA_MIN)) return DELTA_MIN;
    return DELTA_W'(value);
  endfunction

  function automatic tap_part_t clamp_tap(input new_tap_t value);
    if (value > NEW_TAP_W'(TAP_MAX)) return TAP_MAX;
    if (value < NEW_TAP_W'(TAP_MIN)) return TAP_MIN;
    return CANCEL_TAP_W'(value);
  endfunction

  // rs(v, k) of the leakage scale, k = exponent
  function automatic rot_out_t round_shift(input rot_out_t value, input exponent_t shift);
    rot_out_t half;
    if (shift == '0) return value;
    half = ROT_OUT_W'(1) <<< (shift - 1'b1);
    return (value + half) >>> shift;
  endfunction

  error_t error_re_r;
  error_t error_im_r;

  // Operands, from the leakage pass or the update pass
  logic op_valid_r;
  logic op_update_r;
  logic op_first_r;
  logic op_last_r;
  operand_t op_a_re_r;
  operand_t op_a_im_r;
  symbol_part_t op_b_re_r;
  symbol_part_t op_b_im_r;
  exponent_t op_exponent_r;
  shift_t op_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_leak_valid || i_update_valid;
    end
    op_update_r <= i_update_valid;
    op_first_r  <= i_leak_valid && i_leak_first;
    op_last_r   <= i_leak_valid && i_leak_last;
    if (i_update_valid) begin
      op_a_re_r <= OPERAND_W'(error_re_r);
      op_a_im_r <= OPERAND_W'(error_im_r);
      op_b_re_r <= i_update_symbol.i;
      op_b_im_r <= i_update_symbol.q;
      op_exponent_r <= i_update_symbol.exponent;
      op_shift_r <= SHIFT_W'(i_update_norm) - SHIFT_W'(i_update_symbol.exponent)
                    - SHIFT_W'(CANCEL_NORM_UP);
    end else begin
      op_a_re_r <= OPERAND_W'(i_leak_tap.re >>> CANCEL_LEAK_GUARD);
      op_a_im_r <= OPERAND_W'(i_leak_tap.im >>> CANCEL_LEAK_GUARD);
      op_b_re_r <= i_leak_symbol.i;
      op_b_im_r <= i_leak_symbol.q;
      op_exponent_r <= i_leak_symbol.exponent;
      op_shift_r <= '0;
    end
  end

  // Products
  logic pr_valid_r;
  logic pr_update_r;
  logic pr_first_r;
  logic pr_last_r;
  product_t pr_rr_r;
  product_t pr_ii_r;
  product_t pr_ri_r;
  product_t pr_ir_r;
  exponent_t pr_exponent_r;
  shift_t pr_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pr_valid_r <= 1'b0;
    end else begin
      pr_valid_r <= op_valid_r;
    end
    pr_update_r <= op_update_r;
    pr_first_r <= op_first_r;
    pr_last_r <= op_last_r;
    pr_rr_r <= op_a_re_r * op_b_re_r;
    pr_ii_r <= op_a_im_r * op_b_im_r;
    pr_ri_r <= op_a_re_r * op_b_im_r;
    pr_ir_r <= op_a_im_r * op_b_re_r;
    pr_exponent_r <= op_exponent_r;
    pr_shift_r <= op_shift_r;
  end

  // Complex sum, conjugate symbol and rounding half in the update pass
  sum_t update_half;
  logic cs_valid_r;
  logic cs_update_r;
  logic cs_first_r;
  logic cs_last_r;
  sum_t cs_re_r;
  sum_t cs_im_r;
  exponent_t cs_exponent_r;
  shift_t cs_shift_r;

  always_comb begin
    update_half = '0;
    if (pr_shift_r > 0 && pr_shift_r <= SHIFT_W'(RIGHT_MAX)) begin
      update_half = SUM_W'(1) <<< (pr_shift_r - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cs_valid_r <= 1'b0;
    end else begin
      cs_valid_r <= pr_valid_r;
    end
    cs_update_r <= pr_update_r;
    cs_first_r  <= pr_first_r;
    cs_last_r   <= pr_last_r;
    if (pr_update_r) begin
      cs_re_r <= SUM_W'(pr_rr_r) + SUM_W'(pr_ii_r) + update_half;
      cs_im_r <= SUM_W'(pr_ir_r) - SUM_W'(pr_ri_r) + update_half;
    end else begin
      cs_re_r <= SUM_W'(pr_rr_r) - SUM_W'(pr_ii_r);
      cs_im_r <= SUM_W'(pr_ri_r) + SUM_W'(pr_ir_r);
    end
    cs_exponent_r <= pr_exponent_r;
    cs_shift_r <= pr_shift_r;
  end

  // Leakage accumulator
  acc_t acc_re_r;
  acc_t acc_im_r;
  logic acc_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_done_r <= 1'b0;
    end else begin
      acc_done_r <= cs_valid_r && !cs_update_r && cs_last_r;
    end
    if (cs_valid_r && !cs_update_r) begin
      acc_re_r <= (cs_first_r ? '0 : acc_re_r) + (ACC_W'(cs_re_r) <<< cs_exponent_r);
      acc_im_r <= (cs_first_r ? '0 : acc_im_r) + (ACC_W'(cs_im_r) <<< cs_exponent_r);
    end
  end

  // Leakage in the fixed scale of the channel filter
  logic s_valid_r;
  leakage_t s_re_r;
  leakage_t s_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r <= 1'b0;
    end else begin
      s_valid_r <= acc_done_r;
    end
    s_re_r <= clamp_leakage(LEAK_ROUND_W'((acc_re_r + LEAK_HALF) >>> LEAK_SHIFT));
    s_im_r <= clamp_leakage(LEAK_ROUND_W'((acc_im_r + LEAK_HALF) >>> LEAK_SHIFT));
  end

  // Rotator, leakage forward and error back
  logic rot_valid_r;
  logic rot_back_r;
  rot_in_t rot_in_re;
  rot_in_t rot_in_im;
  rot_product_t rot_re_cos_r;
  rot_product_t rot_im_sin_r;
  rot_product_t rot_re_sin_r;
  rot_product_t rot_im_cos_r;
  rot_in_t e_re_r;
  rot_in_t e_im_r;
  logic d_valid_r;

  assign rot_in_re = d_valid_r ? e_re_r : ERROR_IN_W'(s_re_r);
  assign rot_in_im = d_valid_r ? e_im_r : ERROR_IN_W'(s_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_valid_r <= 1'b0;
    end else begin
      rot_valid_r <= s_valid_r || d_valid_r;
    end
    rot_back_r   <= d_valid_r;
    rot_re_cos_r <= rot_in_re * i_cos;
    rot_im_sin_r <= rot_in_im * i_sin;
    rot_re_sin_r <= rot_in_re * i_sin;
    rot_im_cos_r <= rot_in_im * i_cos;
  end

  rot_sum_t rot_sum_re;
  rot_sum_t rot_sum_im;
  rot_out_t rot_out_re;
  rot_out_t rot_out_im;

  always_comb begin
    if (rot_back_r) begin
      rot_sum_re = ROT_SUM_W'(rot_re_cos_r) + ROT_SUM_W'(rot_im_sin_r);
      rot_sum_im = ROT_SUM_W'(rot_im_cos_r) - ROT_SUM_W'(rot_re_sin_r);
    end else begin
      rot_sum_re = ROT_SUM_W'(rot_re_cos_r) - ROT_SUM_W'(rot_im_sin_r);
      rot_sum_im = ROT_SUM_W'(rot_re_sin_r) + ROT_SUM_W'(rot_im_cos_r);
    end
    rot_out_re = ROT_OUT_W'((rot_sum_re + ROTATION_HALF) >>> ROTATION_SHIFT);
    rot_out_im = ROT_OUT_W'((rot_sum_im + ROTATION_HALF) >>> ROTATION_SHIFT);
  end

  // Leakage in the victim's frame
  logic l_valid_r;
  rot_out_t l_re_r;
  rot_out_t l_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l_valid_r <= 1'b0;
    end else begin
      l_valid_r <= rot_valid_r && !rot_back_r;
    end
    l_re_r <= rot_out_re;
    l_im_r <= rot_out_im;
  end

  // Leakage at the sample's exponent
  logic lm_valid_r;
  removed_t lm_re_r;
  removed_t lm_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lm_valid_r <= 1'b0;
    end else begin
      lm_valid_r <= l_valid_r;
    end
    lm_re_r <= clamp_removed(round_shift(l_re_r, i_delayed.exponent));
    lm_im_r <= clamp_removed(round_shift(l_im_r, i_delayed.exponent));
  end

  // Difference, headroom output and error
  diff_t d_re;
  diff_t d_im;
  logic signed [HALF_W:0] h_sum_re;
  logic signed [HALF_W:0] h_sum_im;
  diff_t h_re;
  diff_t h_im;
  mantissa_t out_re;
  mantissa_t out_im;

  always_comb begin
    d_re = DIFF_W'(i_delayed.i) - DIFF_W'(lm_re_r);
    d_im = DIFF_W'(i_delayed.q) - DIFF_W'(lm_im_r);
    h_sum_re = (HALF_W + 1)'(d_re) + (HALF_W + 1)'(1);
    h_sum_im = (HALF_W + 1)'(d_im) + (HALF_W + 1)'(1);
    h_re = DIFF_W'(h_sum_re >>> 1);
    h_im = DIFF_W'(h_sum_im >>> 1);
    out_re = clamp_mantissa(h_re);
    out_im = clamp_mantissa(h_im);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= lm_valid_r;
    end
    e_re_r <= ERROR_IN_W'(d_re) <<< i_delayed.exponent;
    e_im_r <= ERROR_IN_W'(d_im) <<< i_delayed.exponent;
    if (i_cancel) begin
      o_out.exponent <= i_delayed.exponent + 1'b1;
      o_out.i <= out_re;
      o_out.q <= out_im;
    end else begin
      o_out <= i_delayed;
    end
    o_saturated <= i_cancel && (DIFF_W'(out_re) != h_re || DIFF_W'(out_im) != h_im);
  end

  assign o_out_valid = d_valid_r;

  // Error in the source's frame, held through the update pass
  logic es_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      es_valid_r <= 1'b0;
    end else begin
      es_valid_r <= rot_valid_r && rot_back_r;
    end
    if (rot_valid_r && rot_back_r) begin
      error_re_r <= clamp_error(rot_out_re);
      error_im_r <= clamp_error(rot_out_im);
    end
  end

  assign o_error_valid = es_valid_r;

  // Update normalization, rs(inc << NORM_UP, 2*emax + step) as one shift
  wide_t  wide_re;
  wide_t  wide_im;
  delta_t delta_re_r;
  delta_t delta_im_r;

  always_comb begin
    if (cs_shift_r > SHIFT_W'(RIGHT_MAX)) begin
      wide_re = '0;
      wide_im = '0;
    end else if (cs_shift_r > 0) begin
      wide_re = WIDE_W'(cs_re_r) >>> cs_shift_r;
      wide_im = WIDE_W'(cs_im_r) >>> cs_shift_r;
    end else begin
      wide_re = WIDE_W'(cs_re_r) <<< (-cs_shift_r);
      wide_im = WIDE_W'(cs_im_r) <<< (-cs_shift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    delta_re_r <= clamp_delta(wide_re);
    delta_im_r <= clamp_delta(wide_im);
  end

  // New tap, the read tap unchanged where the antenna takes no update
  always_ff @(posedge i_clk) begin
    if (i_update_enable) begin
      o_tap.re <= clamp_tap(NEW_TAP_W'(i_update_tap.re) + NEW_TAP_W'(delta_re_r));
      o_tap.im <= clamp_tap(NEW_TAP_W'(i_update_tap.im) + NEW_TAP_W'(delta_im_r));
    end else begin
      o_tap <= i_update_tap;
    end
  end

`ifndef SYNTHESIS
  // One pass on the multiplier at a time
  pass_overlap_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_leak_valid && i_update_valid))
  else $error("lrx_canceller_lms: leakage and update operands in one cycle");

  rotator_overlap_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s_valid_r && d_valid_r))
  else $error("lrx_canceller_lms: forward and back rotation in one cycle");

  // The accumulator never wraps
  localparam int CHECK_W = ACC_W + 8;
  logic signed [CHECK_W-1:0] acc_check_re_r;
  logic signed [CHECK_W-1:0] acc_check_im_r;

  always_ff @(posedge i_clk) begin
    if (cs_valid_r && !cs_update_r) begin
      acc_check_re_r <= (cs_first_r ? '0 : acc_check_re_r) + (CHECK_W'(cs_re_r) <<< cs_exponent_r);
      acc_check_im_r <= (cs_first_r ? '0 : acc_check_im_r) + (CHECK_W'(cs_im_r) <<< cs_exponent_r);
    end
  end

  acc_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   acc_done_r |-> CHECK_W'(acc_re_r) == acc_check_re_r
                   && CHECK_W'(acc_im_r) == acc_check_im_r)
  else $error("lrx_canceller_lms: leakage accumulator wrapped");

  // The held inputs stay put while the chain uses them
  chain_inputs_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s_valid_r || rot_valid_r || l_valid_r || lm_valid_r || d_valid_r |->
                   $stable(
      i_cos
  ) && $stable(
      i_sin
  ) && $stable(
      i_delayed
  ) && $stable(
      i_cancel
  ))
  else $error("lrx_canceller_lms: rotation, delayed sample or mode changed inside a compute");

  // An update never takes an operand before its error is formed
  update_after_error_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_update_valid |-> !(s_valid_r || rot_valid_r || l_valid_r || lm_valid_r
                                        || d_valid_r))
  else $error("lrx_canceller_lms: update operand while the error is being formed");

  cover_headroom_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) d_valid_r && o_saturated);
`endif

endmodule
