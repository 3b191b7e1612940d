// Running power of each antenna on the interpolated symbols. The log power of
// every symbol lane, from the squares the interpolator hands over, updates its
// channel's average in symbol order and restarts it on the burst start
// symbol. The symbol leaves two cycles later with both antennas' powers.

module lrx_timing_power
  import lrx_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_valid,
    input  symbol_t                                           i_symbol,
    input  logic    [NUM_ANTENNAS-1:0][1:0][SQUARE_SUM_W-1:0] i_square,
    output logic                                              o_valid,
    output symbol_t                                           o_symbol
);

  localparam int STAGES = 2;
  localparam int AVERAGE_W = POWER_W + 2;
  localparam int DELTA_W = AVERAGE_W + 1;
  localparam int AVERAGE_MAX = LOG_POWER_MAX << POWER_FRAC_W;

  typedef logic [SQUARE_SUM_W-1:0] square_sum_t;
  typedef logic [AVERAGE_W-1:0] average_t;
  typedef logic signed [DELTA_W-1:0] delta_t;

  logic        [      STAGES-1:0]             valid_r;

  // Stage 1: power and its leading one
  symbol_t                                    symbol1_r;
  square_sum_t [NUM_ANTENNAS-1:0]             power1_r;
  logic        [NUM_ANTENNAS-1:0][LEAD_W-1:0] lead1_r;
  square_sum_t [NUM_ANTENNAS-1:0]             power_nxt;

  // Stage 2: log power and average
  average_t    [NUM_ANTENNAS-1:0]             average_r   [NUM_CHANNELS];
  average_t    [NUM_ANTENNAS-1:0]             average_nxt;
  symbol_t                                    symbol2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Power and leading one
  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      power_nxt[antenna] = i_square[antenna][0] + i_square[antenna][1];
    end
  end

  always_ff @(posedge i_clk) begin
    symbol1_r <= i_symbol;
    power1_r  <= power_nxt;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      lead1_r[antenna] <= leading_one(power_nxt[antenna]);
    end
  end

  // Average update, v += ((p << 4) - v) >>> 2
  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      power_t   log;
      average_t target;
      average_t previous;
      delta_t   delta;
      log = log_power(power1_r[antenna], lead1_r[antenna], symbol1_r.lane[antenna].exponent);
      target = average_t'(log) << POWER_FRAC_W;
      previous = average_r[symbol1_r.channel][antenna];
      delta = $signed({1'b0, target}) - $signed({1'b0, previous});
      average_nxt[antenna] = symbol1_r.burst_start ? target
                             : previous + average_t'(delta >>> POWER_AVG_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        average_r[channel] <= '0;
      end
    end else if (valid_r[0]) begin
      average_r[symbol1_r.channel] <= average_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    symbol2_r <= symbol1_r;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      symbol2_r.power[antenna] <= power_t'(average_nxt[antenna] >> POWER_FRAC_W);
    end
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_symbol = symbol2_r;

`ifndef SYNTHESIS
  // The average is read and written in the same cycle, so the next symbol of
  // a channel must not follow in the next cycle
  same_channel_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[0] && i_valid |-> i_symbol.channel != symbol1_r.channel)
  else $error("lrx_timing_power: two symbols of one channel in consecutive cycles");

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_antenna_checks
    average_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[0] |-> average_nxt[antenna] <= average_t'(AVERAGE_MAX))
    else $error("lrx_timing_power: running power above the largest log power");

    squares_match_lane_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_valid |-> i_square[antenna][0] == SQUARE_SUM_W'(
        i_symbol.lane[antenna].i * i_symbol.lane[antenna].i
    ) && i_square[antenna][1] == SQUARE_SUM_W'(
        i_symbol.lane[antenna].q * i_symbol.lane[antenna].q
    ))
    else $error("lrx_timing_power: squares do not belong to the symbol");
  end
`endif

endmodule
