// An antenna outside the burst's mask adds nothing to the detector's combined
// product. Three copies of lrx_detector see the same inputs, except that copy
// u_free[x] takes antenna x's lane from a free input, and whenever the mask
// leaves x out, u_free[x] must give the same product as u_ref.
module lrx_detector_diversity_formal
  import lrx_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input chan_mask_t                   i_enable,
    input logic                         i_valid,
    input symbol_t                      i_symbol,
    input sym_lane_t [NUM_ANTENNAS-1:0] i_free_lane,
    input logic                         i_ready
);

  logic      ref_ready;
  logic      ref_valid;
  decision_t ref_decision;

  lrx_detector u_ref (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_enable),
      .i_valid   (i_valid),
      .i_symbol  (i_symbol),
      .o_ready   (ref_ready),
      .o_valid   (ref_valid),
      .o_decision(ref_decision),
      .i_ready   (i_ready)
  );

  logic      past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

  for (genvar x = 0; x < NUM_ANTENNAS; x++) begin : g_free
    localparam int Y = 1 - x;

    symbol_t   symbol;
    logic      free_ready;
    logic      free_valid;
    decision_t free_decision;

    always_comb begin
      symbol = i_symbol;
      symbol.lane[x] = i_free_lane[x];
    end

    lrx_detector u_det (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_enable  (i_enable),
        .i_valid   (i_valid),
        .i_symbol  (symbol),
        .o_ready   (free_ready),
        .o_valid   (free_valid),
        .o_decision(free_decision),
        .i_ready   (i_ready)
    );

    // Property terms: antenna x is left out at the aligned and combined stages
    logic excluded_aligned;
    logic excluded_combined;
    logic combined_equal;
    logic ref_adds_zero;
    logic free_adds_zero;

    assign excluded_aligned = u_ref.aligned_valid_r && !u_ref.aligned_side_r.weights.mask[x];
    assign excluded_combined = u_ref.combined_valid_r && !u_ref.combined_side_r.weights.mask[x];
    assign combined_equal = u_det.combined_i_r == u_ref.combined_i_r
                            && u_det.combined_q_r == u_ref.combined_q_r;
    assign ref_adds_zero = u_ref.aligned_i_r[x] == '0 && u_ref.aligned_q_r[x] == '0;
    assign free_adds_zero = u_det.aligned_i_r[x] == '0 && u_det.aligned_q_r[x] == '0;

`ifdef FORMAL
    // Strengthening for induction: every register of the two copies but
    // antenna x's lane data is equal, and both copies start equal. Each pair
    // is its own assertion, without a guard, so that the solver can replace
    // one register by the other and the multipliers of antenna Y become one.
    // With LRX_PROPERTIES_ONLY defined the copies still start equal, but only
    // the two properties are checked, so that a bounded search for a fault
    // stops at the property rather than at a strengthening assertion.
`ifdef LRX_PROPERTIES_ONLY
`define LRX_SAME(path) \
    always_comb begin \
      if (!past_valid_r) assume (u_det.path == u_ref.path); \
    end
`else
`define LRX_SAME(path) \
    always_comb begin \
      if (!past_valid_r) assume (u_det.path == u_ref.path); \
      assert (u_det.path == u_ref.path); \
    end
`endif

    // Handshake and valid chain
    `LRX_SAME(in_valid_r)
    `LRX_SAME(stored_r)
    `LRX_SAME(reference_valid_r)
    `LRX_SAME(product_valid_r)
    `LRX_SAME(sum_valid_r)
    `LRX_SAME(aligned_valid_r)
    `LRX_SAME(combined_valid_r)
    `LRX_SAME(u_scale_product.valid_r)
    `LRX_SAME(u_scale_product.o_valid)
    `LRX_SAME(u_cordic_product.out_valid_r)
    `LRX_SAME(rotor_valid_r)
    `LRX_SAME(term_valid_r)
    `LRX_SAME(window_valid_r)
    `LRX_SAME(u_scale_window.valid_r)
    `LRX_SAME(u_scale_window.o_valid)
    `LRX_SAME(u_cordic_window.out_valid_r)
    `LRX_SAME(out_valid_r)
    `LRX_SAME(skid_valid_r)
    for (genvar stage = 0; stage <= ANGLE_W; stage++) begin : g_cordic_valid
      `LRX_SAME(u_cordic_product.valid_r[stage])
      `LRX_SAME(u_cordic_window.valid_r[stage])
    end

    // Side fields and antenna Y's data, stage by stage
    `LRX_SAME(in_symbol_r.channel)
    `LRX_SAME(in_symbol_r.burst_start)
    `LRX_SAME(in_symbol_r.period)
    `LRX_SAME(in_symbol_r.timing)
    `LRX_SAME(in_symbol_r.power)
    `LRX_SAME(in_symbol_r.weights)
    `LRX_SAME(in_symbol_r.lane[Y])
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_previous
      `LRX_SAME(previous_r[channel][Y])
    end
    `LRX_SAME(symbol_lane_r[Y])
    `LRX_SAME(reference_lane_r[Y])
    `LRX_SAME(reference_side_r)
    `LRX_SAME(product_ii_r[Y])
    `LRX_SAME(product_qq_r[Y])
    `LRX_SAME(product_qi_r[Y])
    `LRX_SAME(product_iq_r[Y])
    `LRX_SAME(product_scale_r[Y])
    `LRX_SAME(product_side_r)
    `LRX_SAME(z_i_r[Y])
    `LRX_SAME(z_q_r[Y])
    `LRX_SAME(z_side_r)
    `LRX_SAME(aligned_side_r)
    `LRX_SAME(combined_side_r)
`undef LRX_SAME

    always_comb begin
      if (!past_valid_r) begin
        assume (u_det.align_r[Y] == u_ref.align_r[Y]);
        assume (u_det.aligned_i_r[Y] == u_ref.aligned_i_r[Y]);
        assume (u_det.aligned_q_r[Y] == u_ref.aligned_q_r[Y]);
        assume (combined_equal);
      end
    end

    // Checked in reset too, where both copies also take the same steps
    always_comb begin
      if (past_valid_r) begin
        // The properties
        if (excluded_aligned) assert (ref_adds_zero && free_adds_zero);
        if (excluded_combined) assert (combined_equal);
`ifndef LRX_PROPERTIES_ONLY
        // Antenna Y's alignment and aligned term wherever antenna x is left out
        if (!u_ref.z_side_r.weights.mask[x]) assert (u_det.align_r[Y] == u_ref.align_r[Y]);
        if (!u_ref.aligned_side_r.weights.mask[x]) begin
          assert (u_det.aligned_i_r[Y] == u_ref.aligned_i_r[Y]);
          assert (u_det.aligned_q_r[Y] == u_ref.aligned_q_r[Y]);
        end
`endif
      end
    end
`else
    excluded_adds_zero_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     excluded_aligned |-> ref_adds_zero && free_adds_zero)
    else $error("antenna %0d outside the mask added to the aligned product", x);

    excluded_no_effect_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     excluded_combined |-> combined_equal)
    else $error("combined product changed with the lane of antenna %0d, which the mask leaves out", x);

    // The free lane never changes the handshake
    same_handshake_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     free_ready == ref_ready && free_valid == ref_valid)
    else $error("copy with a free lane %0d lost step with the reference copy", x);
`endif
  end

`ifdef FORMAL
  initial past_valid_r = 1'b0;

  // Start in reset
  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
  end
`endif

endmodule
