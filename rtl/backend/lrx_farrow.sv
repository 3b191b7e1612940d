// Cubic Lagrange interpolator for one complex symbol on both antennas. The
// weights are built once from the fraction mu and shared by the two lanes.
// Each lane aligns its four support samples to its own largest exponent, and
// its weighted sum is rounded back to a 16-bit mantissa, moving up one
// exponent step when the result does not fit. The squares of the result go
// out with it for the running power.

module lrx_farrow
  import lrx_pkg::*;
#(
    parameter int MU_W   = 14,
    parameter int META_W = 8
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_valid,
    input  mf_lane_t  [NUM_ANTENNAS-1:0]                        i_taps  [4],
    input  logic      [        MU_W-1:0]                        i_mu,
    input  logic      [      META_W-1:0]                        i_meta,
    output logic                                                o_valid,
    output sym_lane_t [NUM_ANTENNAS-1:0]                        o_lane,
    output logic      [NUM_ANTENNAS-1:0][1:0][SQUARE_SUM_W-1:0] o_square,
    output logic      [      META_W-1:0]                        o_meta
);

  localparam int TAPS = 4;
  localparam int STAGES = 6;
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
  localparam logic signed [SUM_W-1:0] MANT_MAX = SUM_W'((1 << (SYM_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] MANT_MIN = -SUM_W'(1 << (SYM_W - 1));

  typedef logic signed [MF_MANT_W-1:0] mant_t;
  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [M_W-1:0] q_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  logic      [      STAGES-1:0] valid_r;
  logic      [      META_W-1:0] meta_r         [      STAGES];

  // Stage 1: largest exponent of each lane, A = mu * (mu - 1)
  q_t                           m1_r;
  q_t                           a1_r;
  exponent_t                    exp1_r         [NUM_ANTENNAS];
  mf_lane_t                     taps1_r        [NUM_ANTENNAS] [TAPS];
  q_t                           m_in;
  exponent_t                    exp_max        [NUM_ANTENNAS];
  wide_t                        a_product;
  q_t                           m_in_minus_one;

  // Stage 2: alignment, A/6 and B/2
  q_t                           m2_r;
  q_t                           a6_r;
  q_t                           b2_r;
  exponent_t                    exp2_r         [NUM_ANTENNAS];
  mant_t                        i2_r           [NUM_ANTENNAS] [TAPS];
  mant_t                        q2_r           [NUM_ANTENNAS] [TAPS];
  wide_t                        a6_product;

  // Stage 3: weights
  coef_t                        h3_r           [        TAPS];
  exponent_t                    exp3_r         [NUM_ANTENNAS];
  mant_t                        i3_r           [NUM_ANTENNAS] [TAPS];
  mant_t                        q3_r           [NUM_ANTENNAS] [TAPS];
  wide_t                        h_product      [        TAPS];
  q_t                           m_factor       [        TAPS];

  // Stage 4: products
  product_t                     pi4_r          [NUM_ANTENNAS] [TAPS];
  product_t                     pq4_r          [NUM_ANTENNAS] [TAPS];
  exponent_t                    exp4_r         [NUM_ANTENNAS];

  // Stage 5: sums rounded at two scales
  sum_t                         yi1_r          [NUM_ANTENNAS];
  sum_t                         yq1_r          [NUM_ANTENNAS];
  sum_t                         yi2_r          [NUM_ANTENNAS];
  sum_t                         yq2_r          [NUM_ANTENNAS];
  exponent_t                    exp5_r         [NUM_ANTENNAS];

  // Stage 6: output select and squares
  sym_lane_t [NUM_ANTENNAS-1:0] sel_lane;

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
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      exp_max[antenna] = i_taps[0][antenna].exponent;
      for (int tap = 1; tap < TAPS; tap++) begin
        if (i_taps[tap][antenna].exponent > exp_max[antenna]) begin
          exp_max[antenna] = i_taps[tap][antenna].exponent;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    m1_r   <= m_in;
    a1_r   <= q_t'(a_product >>> Q);
    exp1_r <= exp_max;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        taps1_r[antenna][tap] <= i_taps[tap][antenna];
      end
    end
  end

  // Stage 2
  assign a6_product = wide_t'(a1_r) * wide_t'(SIXTH);

  always_ff @(posedge i_clk) begin
    m2_r   <= m1_r;
    a6_r   <= q_t'(a6_product >>> (Q + 1));
    b2_r   <= (a1_r >>> 1) - ONE;
    exp2_r <= exp1_r;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        i2_r[antenna][tap] <= taps1_r[antenna][tap].i
                              >>> (exp1_r[antenna] - taps1_r[antenna][tap].exponent);
        q2_r[antenna][tap] <= taps1_r[antenna][tap].q
                              >>> (exp1_r[antenna] - taps1_r[antenna][tap].exponent);
      end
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
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        pi4_r[antenna][tap] <= product_t'(i3_r[antenna][tap]) * product_t'(h3_r[tap]);
        pq4_r[antenna][tap] <= product_t'(q3_r[antenna][tap]) * product_t'(h3_r[tap]);
      end
    end
    exp4_r <= exp3_r;
  end

  // Stage 5: the four products and the rounding constant go into one adder
  // tree per scale, which keeps the interpolator at six stages
  function automatic sum_t rounded(product_t products[TAPS], int shift);
    sum_t total;
    total = sum_t'(1) <<< (shift - 1);
    for (int tap = 0; tap < TAPS; tap++) begin
      total = total + sum_t'(products[tap]);
    end
    return total >>> shift;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      yi1_r[antenna] <= rounded(pi4_r[antenna], Q);
      yq1_r[antenna] <= rounded(pq4_r[antenna], Q);
      yi2_r[antenna] <= rounded(pi4_r[antenna], Q + 1);
      yq2_r[antenna] <= rounded(pq4_r[antenna], Q + 1);
    end
    exp5_r <= exp4_r;
  end

  // Stage 6
  function automatic sym_t saturate(sum_t value);
    if (value > MANT_MAX) begin
      return sym_t'(MANT_MAX);
    end
    if (value < MANT_MIN) begin
      return sym_t'(MANT_MIN);
    end
    return sym_t'(value);
  endfunction

  function automatic logic in_range(sum_t value);
    return value == sum_t'(sym_t'(value));
  endfunction

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      logic fits;
      fits                       = in_range(yi1_r[antenna]) && in_range(yq1_r[antenna]);
      sel_lane[antenna].i        = saturate(yi1_r[antenna]);
      sel_lane[antenna].q        = saturate(yq1_r[antenna]);
      sel_lane[antenna].exponent = exp5_r[antenna];
      if (!fits && exp5_r[antenna] != EXP_MAX) begin
        sel_lane[antenna].i        = saturate(yi2_r[antenna]);
        sel_lane[antenna].q        = saturate(yq2_r[antenna]);
        sel_lane[antenna].exponent = exp5_r[antenna] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_lane <= sel_lane;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      o_square[antenna][0] <= SQUARE_SUM_W'(sel_lane[antenna].i * sel_lane[antenna].i);
      o_square[antenna][1] <= SQUARE_SUM_W'(sel_lane[antenna].q * sel_lane[antenna].q);
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_meta  = meta_r[STAGES-1];

`ifndef SYNTHESIS
  weight_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[2] |-> h3_r[1] >= 0 && h3_r[2] >= 0 && h3_r[0] <= 0 && h3_r[3] <= 0)
  else $error("lrx_farrow: Lagrange weight with the wrong sign");

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_lane_checks
    half_scale_fits_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] |-> in_range(
        yi2_r[antenna]
    ) && in_range(
        yq2_r[antenna]
    ))
    else $error("lrx_farrow: half-scale result does not fit");

    // A lane whose support is all zero, such as a disabled antenna, stays zero
    zero_lane_stays_zero_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_valid && i_taps[0][antenna].i == '0 && i_taps[0][antenna].q == '0
                     && i_taps[1][antenna].i == '0 && i_taps[1][antenna].q == '0
                     && i_taps[2][antenna].i == '0 && i_taps[2][antenna].q == '0
                     && i_taps[3][antenna].i == '0 && i_taps[3][antenna].q == '0
                     |-> ##STAGES o_lane[antenna].i == '0 && o_lane[antenna].q == '0)
    else $error("lrx_farrow: zero support gave a nonzero symbol");
  end
`endif

endmodule
