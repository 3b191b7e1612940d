// Timing unit replays of several channels at once against the round robin of
// the scheduler: while the channels all replay, each one in turn gets a symbol.
// Both antennas carry data, and each channel's burst has its own weights.
module tb_timing_replay;
  import lrx_pkg::*;

  localparam int SPACING = 40;
  localparam int DETECT_DELAY = 7;
  localparam int FIRE_PERIOD = 40;
  localparam int ACQUISITION = 96;
  localparam int REALTIME_SAMPLES = 4;
  localparam int LAST_PERIOD = 170;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int NUM_REPLAYS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
  end

  // Device under test
  chan_mask_t enable = '0;
  logic sample_valid = 1'b0;
  mf_sample_t sample = '0;
  logic burst_start_valid = 1'b0;
  burst_start_t burst_start = '0;
  chan_mask_t squelch_open = '0;
  logic symbol_valid;
  symbol_t symbol;

  lrx_timing u_timing (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .i_valid            (sample_valid),
      .i_sample           (sample),
      .i_burst_start_valid(burst_start_valid),
      .i_burst_start      (burst_start),
      .i_squelch_open     (squelch_open),
      .o_valid            (symbol_valid),
      .o_symbol           (symbol),
      .i_ready            (1'b1)
  );

  // Replaying channels in increasing channel order, with the weights of their bursts
  int replay_channels[NUM_REPLAYS] = '{2, 6, 11};
  weights_t replay_weights[NUM_REPLAYS] = '{
      '{mask: 2'b01, shifted: 1'b0, shift: 3'd0},
      '{mask: 2'b11, shifted: 1'b1, shift: 3'd3},
      '{mask: 2'b10, shifted: 1'b0, shift: 3'd0}
  };

  // Output symbols in order
  int symbol_channel[$];
  int symbol_base[$];
  int symbol_first[$];
  weights_t symbol_weights[$];
  int symbol_ready[$];
  int symbol_replay[$];

  always @(posedge clk) begin
    if (rst_n && symbol_valid) begin
      symbol_channel.push_back(int'(symbol.channel));
      symbol_base.push_back(int'(symbol.period));
      symbol_first.push_back(int'(symbol.burst_start));
      symbol_weights.push_back(symbol.weights);
      symbol_ready.push_back(int'(symbol.ready));
      symbol_replay.push_back(int'(symbol.replay));
    end
  end

  logic [31:0] lfsr = 32'h1357_9BDF;

  function automatic logic [31:0] next_random();
    lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
    return lfsr;
  endfunction

  // One sample of every replaying channel per round, 40 cycles apart, and a
  // burst start on every channel at the same period
  task automatic drive();
    for (int period = 0; period <= LAST_PERIOD; period++) begin
      foreach (replay_channels[k]) begin
        logic [31:0] value = next_random();
        logic [31:0] value_b = next_random();
        @(negedge clk);
        sample_valid = 1'b1;
        sample.channel = chan_t'(replay_channels[k]);
        sample.period = period_t'(period);
        sample.lane[ANTENNA_A].exponent = '0;
        sample.lane[ANTENNA_A].i = MF_MANT_W'(value[15:0]);
        sample.lane[ANTENNA_A].q = MF_MANT_W'(value[31:16]);
        sample.lane[ANTENNA_B].exponent = exponent_t'(value_b[2:0]);
        sample.lane[ANTENNA_B].i = MF_MANT_W'(value_b[15:0]);
        sample.lane[ANTENNA_B].q = MF_MANT_W'(value_b[31:16]);
        @(negedge clk);
        sample_valid = 1'b0;
        repeat (DETECT_DELAY - 1) @(negedge clk);
        if (period == FIRE_PERIOD) begin
          burst_start_valid   = 1'b1;
          burst_start.channel = chan_t'(replay_channels[k]);
          burst_start.period  = period_t'(period);
          burst_start.weights = replay_weights[k];
        end
        @(negedge clk);
        burst_start_valid = 1'b0;
        repeat (SPACING - DETECT_DELAY - 1) @(negedge clk);
      end
    end
    repeat (400) @(negedge clk);
  endtask

  function automatic int position_of(int channel);
    foreach (replay_channels[k]) begin
      if (replay_channels[k] == channel) return k;
    end
    return -1;
  endfunction

  // A symbol belongs to the replay when its last support sample was not among
  // its channel's four newest when the replay began
  function automatic bit is_replay(int base);
    return base + 2 <= FIRE_PERIOD + ACQUISITION - REALTIME_SAMPLES;
  endfunction

  function automatic void check_order();
    int first_index[NUM_REPLAYS];
    int last_replay[NUM_REPLAYS];
    int window_start = 0;
    int window_end;
    int checked = 0;
    int replays_checked = 0;
    foreach (first_index[k]) begin
      first_index[k] = -1;
      last_replay[k] = -1;
    end
    foreach (symbol_channel[index]) begin
      int k = position_of(symbol_channel[index]);
      if (k < 0) begin
        $display("FAIL: symbol of channel %0d, which has no burst", symbol_channel[index]);
        errors++;
        continue;
      end
      if (first_index[k] < 0) begin
        first_index[k] = index;
        if (!symbol_first[index]) begin
          $display("FAIL: first symbol of channel %0d without burst_start", symbol_channel[index]);
          errors++;
        end
      end
      if (is_replay(symbol_base[index])) last_replay[k] = index;
      // Before the replay bound A + K, A = P0 + 96, a symbol is due at the
      // bound, and after it at its base plus 4. No period wraps in this run.
      begin
        int bound = FIRE_PERIOD + ACQUISITION + CANCEL_REPLAY_WAIT;
        int replay = symbol_base[index] + CANCEL_READY_LAG < bound;
        int ready = replay ? bound : symbol_base[index] + CANCEL_READY_LAG;
        if (symbol_replay[index] != replay || symbol_ready[index] != ready) begin
          if (errors < 20) begin
            $display("FAIL: symbol %0d of channel %0d at %0d has replay %0d ready %0d, want %0d %0d",
                     index, symbol_channel[index], symbol_base[index], symbol_replay[index],
                     symbol_ready[index], replay, ready);
          end
          errors++;
        end
        if (replay) replays_checked++;
      end
      if (symbol_weights[index] != replay_weights[k]) begin
        if (errors < 20) begin
          $display("FAIL: symbol %0d of channel %0d has weights %b, its burst %b", index,
                   symbol_channel[index], symbol_weights[index], replay_weights[k]);
        end
        errors++;
      end
    end
    foreach (first_index[k]) begin
      if (first_index[k] < 0 || last_replay[k] < 0) begin
        $display("FAIL: channel %0d delivered no replay", replay_channels[k]);
        errors++;
        return;
      end
      if (first_index[k] > window_start) window_start = first_index[k];
    end

    // Every channel still has replay symbols to come when the last one begins
    window_end = symbol_channel.size();
    foreach (last_replay[k]) begin
      if (last_replay[k] < window_start) begin
        $display(
            "FAIL: channel %0d finished its replay (symbol %0d) before channel %0d began (symbol %0d)",
            replay_channels[k], last_replay[k], symbol_channel[window_start], window_start);
        errors++;
      end
      if (last_replay[k] < window_end) window_end = last_replay[k];
    end

    // Round robin: each symbol goes to the next channel after the previous one
    for (int index = window_start + 1; index <= window_end; index++) begin
      int previous = position_of(symbol_channel[index-1]);
      int expected = replay_channels[(previous+1)%NUM_REPLAYS];
      checked++;
      if (symbol_channel[index] != expected) begin
        if (errors < 20) begin
          $display(
              "FAIL: symbol %0d of the replays went to channel %0d after channel %0d, expected channel %0d",
              index, symbol_channel[index], symbol_channel[index-1], expected);
        end
        errors++;
      end
    end
    if (window_end >= window_start) begin
      $display(
          "timing_replay: %0d symbols, replays overlap on symbols %0d to %0d, %0d turns checked",
          symbol_channel.size(), window_start, window_end, checked);
    end else begin
      $display("timing_replay: %0d symbols, the replays do not overlap", symbol_channel.size());
    end
    $display("timing_replay: replay flag and due period checked on %0d symbols, %0d in the replay",
             symbol_channel.size(), replays_checked);
    if (replays_checked == 0) begin
      $display("FAIL: no replay symbol");
      errors++;
    end
    if (checked < 3 * NUM_REPLAYS && errors == 0) begin
      $display("FAIL: only %0d turns checked", checked);
      errors++;
    end
  endfunction

  initial begin
    foreach (replay_channels[k]) enable[replay_channels[k]] = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    drive();
    check_order();
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
