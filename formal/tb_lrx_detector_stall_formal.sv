// Random driver for the detector's stall properties in simulation. Symbols
// follow the rules of the timing unit, and the decision side stalls in short
// random gaps and in spells of up to 300 cycles.
module tb_lrx_detector_stall_formal;

  import lrx_pkg::*;

  localparam int CYCLES = 200000;
  localparam int MIN_HELD = 20000;
  localparam int MIN_LONGEST = 200;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  chan_mask_t enable;
  logic       valid;
  symbol_t    symbol;
  logic       ready;

  weights_t   weights_of[NUM_CHANNELS];
  logic       taken;
  int         stall_left;
  int         held;
  int         run;
  int         longest;

  lrx_detector_stall_formal u_props (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_valid (valid),
      .i_symbol(symbol),
      .i_ready (ready)
  );

  always #1 clk = ~clk;

  // Cycles with the input held, and the longest run of them
  always @(posedge clk) begin
    taken <= valid && u_props.ready;
    if (rst_n && u_props.input_waits) begin
      held <= held + 1;
      run  <= run + 1;
      if (run + 1 > longest) longest <= run + 1;
    end else begin
      run <= 0;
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

  initial begin
    held = 0;
    run = 0;
    longest = 0;
    stall_left = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      weights_of[channel] = random_weights();
    end
    enable = '1;
    valid = 1'b0;
    symbol = '0;
    ready = 1'b1;
    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // A symbol offered stays until it is taken, as from the timing unit
      if (!valid || taken) begin
        valid = ($urandom % 3) != 0;
        symbol.channel = chan_t'($urandom % 4);
        symbol.burst_start = ($urandom % 16) == 0;
        symbol.period = period_t'($urandom);
        symbol.timing = timing_t'($urandom);
        symbol.power[0] = power_t'($urandom);
        symbol.power[1] = power_t'($urandom);
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          symbol.lane[antenna].exponent = exponent_t'($urandom);
          symbol.lane[antenna].i = SYM_W'($urandom);
          symbol.lane[antenna].q = SYM_W'($urandom);
        end
        // The weights of a channel move only with a burst start symbol
        if (symbol.burst_start && valid) begin
          weights_of[symbol.channel] = random_weights();
        end
        symbol.weights = weights_of[symbol.channel];
      end
      // Short random gaps on the decision side, and now and then a spell
      if (stall_left > 0) stall_left--;
      else if ($urandom % 2000 == 0) stall_left = 1 + $urandom % 300;
      ready = stall_left == 0 && ($urandom % 4) != 0;
      if ($urandom % 5000 == 0) enable[$urandom % 4] = 1'b0;
      if ($urandom % 500 == 0) enable = '1;
      rst_n = (cycle % 99991) != 50000;
    end
    $display("input held in %0d cycles, longest run %0d", held, longest);
    if (held < MIN_HELD || longest < MIN_LONGEST) begin
      $display("FAIL: too few or too short input holds");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
