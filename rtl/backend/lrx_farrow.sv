// Cubic Lagrange interpolator for one complex symbol. The four support
// samples are aligned to their largest exponent while the weights are built
// from the fraction mu, then the weighted sum is rounded back to a 16-bit
// mantissa, moving up one exponent step when the result does not fit.

module lrx_farrow
  import lrx_pkg::*;
#(
    parameter int MU_W   = 14,
    parameter int META_W = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  exponent_t                   i_exponent[4],
    input  logic signed [MF_MANT_W-1:0] i_i       [4],
    input  logic signed [MF_MANT_W-1:0] i_q       [4],
    input  logic        [     MU_W-1:0] i_mu,
    input  logic        [   META_W-1:0] i_meta,
    output logic                        o_valid,
    output exponent_t                   o_exponent,
    output logic signed [    SYM_W-1:0] o_i,
    output logic signed [    SYM_W-1:0] o_q,
    output logic        [   META_W-1:0] o_meta
);

  localparam int TAPS = 4;
  localparam int STAGES = 8;
  localparam int Q = 16;
  localparam int M_W = Q + 3;
  localparam int COEF_W = 18;
  localparam int WIDE_W = 2 * M_W;
  localparam int PRODUCT_W = MF_MANT_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam logic signed [M_W-1:0] ONE = M_W'(1) <<< Q;
  localparam logic signed [M_W-1:0] TWO = M_W'(2) <<< Q;
  localparam logic signed [M_W-1:0] SIXTH = M_W'(21845);
  localparam exponent_t EXP_MAX = '1;
  localparam logic signed [SUM_W-1:0] MANT_MAX = SUM_W'((1 << (MF_MANT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] MANT_MIN = -SUM_W'(1 << (MF_MANT_W - 1));

  typedef logic signed [MF_MANT_W-1:0] mant_t;
  typedef logic signed [M_W-1:0] q_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic      [STAGES-1:0] valid_r;
  logic      [META_W-1:0] meta_r         [STAGES];

  // Stage 1: largest exponent, A = mu * (mu - 1)
  q_t                     m1_r;
  q_t                     a1_r;
  exponent_t              exp1_r;
  exponent_t              e1_r           [  TAPS];
  mant_t                  i1_r           [  TAPS];
  mant_t                  q1_r           [  TAPS];
  q_t                     m_in;
  exponent_t              exp_max;
  wide_t                  a_product;
  q_t                     m_in_minus_one;

  // Stage 2: alignment, A/6 and B/2
  q_t                     m2_r;
  q_t                     a6_r;
  q_t                     b2_r;
  exponent_t              exp2_r;
  mant_t                  i2_r           [  TAPS];
  mant_t                  q2_r           [  TAPS];
  wide_t                  a6_product;

  // Stage 3: weights
  coef_t                  h3_r           [  TAPS];
  exponent_t              exp3_r;
  mant_t                  i3_r           [  TAPS];
  mant_t                  q3_r           [  TAPS];
  wide_t                  h_product      [  TAPS];
  q_t                     m_factor       [  TAPS];

  // Stage 4: products
  product_t               pi4_r          [  TAPS];
  product_t               pq4_r          [  TAPS];
  exponent_t              exp4_r;

  // Stage 5: pair sums
  sum_t                   si5_r          [     2];
  sum_t                   sq5_r          [     2];
  exponent_t              exp5_r;

  // Stage 6: total
  sum_t                   si6_r;
  sum_t                   sq6_r;
  exponent_t              exp6_r;

  // Stage 7: rounding at two scales
  sum_t                   yi1_r;
  sum_t                   yq1_r;
  sum_t                   yi2_r;
  sum_t                   yq2_r;
  exponent_t              exp7_r;

  // Stage 8: output select
  logic                   fits;
  mant_t                  sel_i;
  mant_t                  sel_q;
  exponent_t              sel_exp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0] <= i_meta;
    for (int stage = 1; stage < STAGES; stage++) begin
      meta_r[stage] <= meta_r[stage-1];
    end
  end

  // Stage 1
  assign m_in = q_t'({i_mu, 2'b00});
  assign m_in_minus_one = m_in - ONE;
  assign a_product = wide_t'(m_in) * wide_t'(m_in_minus_one);

  always_comb begin
    exp_max = i_exponent[0];
    for (int tap = 1; tap < TAPS; tap++) begin
      if (i_exponent[tap] > exp_max) begin
        exp_max = i_exponent[tap];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    m1_r   <= m_in;
    a1_r   <= q_t'(a_product >>> Q);
    exp1_r <= exp_max;
    e1_r   <= i_exponent;
    i1_r   <= i_i;
    q1_r   <= i_q;
  end

  // Stage 2
  assign a6_product = wide_t'(a1_r) * wide_t'(SIXTH);

  always_ff @(posedge i_clk) begin
    m2_r   <= m1_r;
    a6_r   <= q_t'(a6_product >>> (Q + 1));
    b2_r   <= (a1_r >>> 1) - ONE;
    exp2_r <= exp1_r;
    for (int tap = 0; tap < TAPS; tap++) begin
      i2_r[tap] <= i1_r[tap] >>> (exp1_r - e1_r[tap]);
      q2_r[tap] <= q1_r[tap] >>> (exp1_r - e1_r[tap]);
    end
  end

  // Stage 3
  assign m_factor[0]  = m2_r - TWO;
  assign m_factor[1]  = m2_r - ONE;
  assign m_factor[2]  = m2_r;
  assign m_factor[3]  = m2_r + ONE;
  assign h_product[0] = wide_t'(a6_r) * wide_t'(m_factor[0]);
  assign h_product[1] = wide_t'(b2_r) * wide_t'(m_factor[1]);
  assign h_product[2] = wide_t'(b2_r) * wide_t'(m_factor[2]);
  assign h_product[3] = wide_t'(a6_r) * wide_t'(m_factor[3]);

  always_ff @(posedge i_clk) begin
    h3_r[0] <= -coef_t'(h_product[0] >>> Q);
    h3_r[1] <= coef_t'(h_product[1] >>> Q);
    h3_r[2] <= -coef_t'(h_product[2] >>> Q);
    h3_r[3] <= coef_t'(h_product[3] >>> Q);
    exp3_r  <= exp2_r;
    i3_r    <= i2_r;
    q3_r    <= q2_r;
  end

  // Stage 4
  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < TAPS; tap++) begin
      pi4_r[tap] <= product_t'(i3_r[tap]) * product_t'(h3_r[tap]);
      pq4_r[tap] <= product_t'(q3_r[tap]) * product_t'(h3_r[tap]);
    end
    exp4_r <= exp3_r;
  end

  // Stages 5 and 6
  always_ff @(posedge i_clk) begin
    si5_r[0] <= sum_t'(pi4_r[0]) + sum_t'(pi4_r[1]);
    si5_r[1] <= sum_t'(pi4_r[2]) + sum_t'(pi4_r[3]);
    sq5_r[0] <= sum_t'(pq4_r[0]) + sum_t'(pq4_r[1]);
    sq5_r[1] <= sum_t'(pq4_r[2]) + sum_t'(pq4_r[3]);
    exp5_r   <= exp4_r;
    si6_r    <= si5_r[0] + si5_r[1];
    sq6_r    <= sq5_r[0] + sq5_r[1];
    exp6_r   <= exp5_r;
  end

  // Stage 7
  always_ff @(posedge i_clk) begin
    yi1_r  <= (si6_r + sum_t'(1 << (Q - 1))) >>> Q;
    yq1_r  <= (sq6_r + sum_t'(1 << (Q - 1))) >>> Q;
    yi2_r  <= (si6_r + sum_t'(1 << Q)) >>> (Q + 1);
    yq2_r  <= (sq6_r + sum_t'(1 << Q)) >>> (Q + 1);
    exp7_r <= exp6_r;
  end

  // Stage 8
  function automatic mant_t saturate(sum_t value);
    if (value > MANT_MAX) begin
      return mant_t'(MANT_MAX);
    end
    if (value < MANT_MIN) begin
      return mant_t'(MANT_MIN);
    end
    return mant_t'(value);
  endfunction

  function automatic logic in_range(sum_t value);
    return value == sum_t'(mant_t'(value));
  endfunction

  assign fits = in_range(yi1_r) && in_range(yq1_r);

  always_comb begin
    sel_i   = saturate(yi1_r);
    sel_q   = saturate(yq1_r);
    sel_exp = exp7_r;
    if (!fits && exp7_r != EXP_MAX) begin
      sel_i   = saturate(yi2_r);
      sel_q   = saturate(yq2_r);
      sel_exp = exp7_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    o_i        <= sel_i;
    o_q        <= sel_q;
    o_exponent <= sel_exp;
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_meta  = meta_r[STAGES-1];

`ifndef SYNTHESIS
  weight_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[2] |-> h3_r[1] >= 0 && h3_r[2] >= 0 && h3_r[0] <= 0 && h3_r[3] <= 0)
  else $error("lrx_farrow: Lagrange weight with the wrong sign");

  half_scale_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[6] |-> in_range(
      yi2_r
  ) && in_range(
      yq2_r
  ))
  else $error("lrx_farrow: half-scale result does not fit");
`endif

endmodule
