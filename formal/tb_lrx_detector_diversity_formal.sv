// Random driver for the excluded-antenna properties of the detector in
// simulation. Symbols follow the rules of the timing unit: the weights of a
// channel change only on its burst start symbol, the mask is never empty and
// a shift comes only with both antennas. The free lanes are random.
module tb_lrx_detector_diversity_formal;

  import lrx_pkg::*;

  localparam int CYCLES = 100000;
  localparam int MIN_CHECKS = 5000;
  localparam int MIN_LEADING = 500;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  chan_mask_t                   enable;
  logic                         valid;
  symbol_t                      symbol;
  sym_lane_t [NUM_ANTENNAS-1:0] free_lane;
  logic                         ready;

  weights_t                     weights_of        [NUM_CHANNELS];
  int                           checks            [NUM_ANTENNAS];
  int                           leading           [NUM_ANTENNAS];

  lrx_detector_diversity_formal u_props (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_enable   (enable),
      .i_valid    (valid),
      .i_symbol   (symbol),
      .i_free_lane(free_lane),
      .i_ready    (ready)
  );

  always #1 clk = ~clk;

  // Products checked with an antenna left out, and those where the left-out
  // antenna's free lane has the larger scale, so it would set the alignment
  // of the other antenna if the mask were ignored there
  for (genvar x = 0; x < NUM_ANTENNAS; x++) begin : g_count
    always @(posedge clk) begin
      if (rst_n) begin
        if (u_props.g_free[x].excluded_combined && u_props.u_ref.combined_i_r != '0) begin
          checks[x] <= checks[x] + 1;
        end
        if (u_props.g_free[x].u_det.product_valid_r && !u_props.g_free[x].u_det.hold
            && !u_props.g_free[x].u_det.product_side_r.weights.mask[x]
            && u_props.g_free[x].u_det.product_side_r.weights.mask[1-x]
            && u_props.g_free[x].u_det.product_scale_r[x]
               > u_props.g_free[x].u_det.product_scale_r[1-x]) begin
          leading[x] <= leading[x] + 1;
        end
      end
    end
  end

  function automatic weights_t random_weights();
    weights_t weights;
    case ($urandom % 3)
      0: weights.mask = 2'b01;
      1: weights.mask = 2'b10;
      default: weights.mask = 2'b11;
    endcase
    weights.shifted = 1'($urandom);
    weights.shift = (weights.mask == 2'b11) ? WEIGHT_SHIFT_W'($urandom) : '0;
    return weights;
  endfunction

  function automatic sym_lane_t random_lane();
    sym_lane_t lane;
    lane.exponent = exponent_t'($urandom);
    lane.i = SYM_W'($urandom);
    lane.q = SYM_W'($urandom);
    // Small symbols now and then, as after a fade
    if ($urandom % 8 == 0) begin
      lane.i = lane.i >>> ($urandom % 14);
      lane.q = lane.q >>> ($urandom % 14);
    end
    return lane;
  endfunction

  initial begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      checks[antenna]  = 0;
      leading[antenna] = 0;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      weights_of[channel] = random_weights();
    end
    enable = '1;
    valid = 1'b0;
    symbol = '0;
    free_lane = '0;
    ready = 1'b1;
    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      valid = ($urandom % 4) != 0;
      // Mostly four channels, so that a symbol's reference is often the
      // previous symbol of its channel
      symbol.channel = ($urandom % 4 != 0) ? chan_t'($urandom % 4) : chan_t'($urandom);
      symbol.burst_start = ($urandom % 8) == 0;
      symbol.period = period_t'($urandom);
      symbol.timing = timing_t'($urandom);
      symbol.power[0] = power_t'($urandom);
      symbol.power[1] = power_t'($urandom);
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        symbol.lane[antenna] = random_lane();
        free_lane[antenna]   = random_lane();
      end
      // A new burst may change the weights; they are fixed inside it. A
      // symbol is taken only when the detector is ready, so the weights of
      // the channel move only with a burst start symbol that is taken.
      if (symbol.burst_start && u_props.ref_ready && valid) begin
        weights_of[symbol.channel] = random_weights();
      end
      symbol.weights = weights_of[symbol.channel];
      // Channel enables drop now and then
      if ($urandom % 500 == 0) enable[$urandom % 4] = 1'b0;
      if ($urandom % 50 == 0) enable = '1;
      // Stall phases on the decision side
      ready = ($urandom % 8) < ((cycle % 4000) < 1000 ? 2 : 7);
      rst_n = (cycle % 49999) != 25000;
    end
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      $display("antenna %0d left out: %0d products checked, %0d with the larger scale", antenna,
               checks[antenna], leading[antenna]);
      if (checks[antenna] < MIN_CHECKS || leading[antenna] < MIN_LEADING) begin
        $display("FAIL: too few products with antenna %0d left out", antenna);
        $fatal(1);
      end
    end
    $display("PASS");
    $finish;
  end

endmodule
