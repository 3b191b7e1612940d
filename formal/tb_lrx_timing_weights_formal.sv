// Random driver for the timing weights properties in simulation, with the
// real estimator and sample buffer. Six channels take samples in turn with
// consecutive periods; a burst start with random weights follows a written
// sample of its channel, mostly long after the last one, so that the channel
// acquires and runs, and sometimes soon after it, so that a new burst meets a
// running stream or an acquisition in progress. Channels are disabled now and
// then, the symbol output stalls in short spells and the unit is reset once.
module tb_lrx_timing_weights_formal;

  import lrx_pkg::*;

  localparam int CYCLES = 1200000;
  localparam int CHANNELS = 6;
  localparam int DETECT_DELAY = 4;
  localparam int MIN_LEFT = 5000;
  localparam int MIN_FIRST = 200;
  localparam int MIN_BOTH = 1500;
  localparam int MIN_OVERLAP = 200;
  localparam int MIN_LATE = 50;
  localparam int STALL_LIMIT = 400;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  chan_mask_t   enable;
  logic         valid;
  mf_sample_t   sample;
  logic         burst_start_valid;
  burst_start_t burst_start;
  chan_mask_t   squelch_open;
  logic [15:0]  squelch_lfsr;
  logic         ready;
  logic         watch;

  period_t      next_period      [CHANNELS];
  int           since_burst      [CHANNELS];
  int           since_enable     [CHANNELS];
  int           stall_left;
  int           held;
  int           left;
  int           left_first;
  int           left_both;
  int           left_overlap;
  int           started_late;

  lrx_timing_weights_formal u_props (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .i_valid            (valid),
      .i_sample           (sample),
      .i_burst_start_valid(burst_start_valid),
      .i_burst_start      (burst_start),
      .i_squelch_open     (squelch_open),
      .i_ready            (ready),
      .i_watch            (watch),
      .i_estimate_valid   (1'b0),
      .i_estimate_acquired(1'b0),
      .i_estimate_channel ('0),
      .i_estimate_period  ('0),
      .i_estimate_timing  ('0)
  );

  always #1 clk = ~clk;

  // Watched symbols that left: all, burst start symbols, symbols with both
  // antennas weighted, and symbols that left after a newer burst start of
  // their channel had already reached the unit. Also the symbols started
  // while the window of the channel's next burst already had other weights.
  always @(posedge clk) begin
    if (rst_n && u_props.watch_pick
        && u_props.u_timing.window_weights_r[u_props.start_channel]
           != u_props.stream_weights_r[u_props.start_channel]) begin
      started_late <= started_late + 1;
    end
    if (rst_n && u_props.watch_leaves) begin
      left <= left + 1;
      if (u_props.watch_first_r) left_first <= left_first + 1;
      if (u_props.watch_weights_r.mask == 2'b11 && u_props.watch_weights_r.shift != '0) begin
        left_both <= left_both + 1;
      end
      if (u_props.event_weights_r[u_props.watch_channel_r] != u_props.watch_weights_r) begin
        left_overlap <= left_overlap + 1;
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

  initial begin
    stall_left = 0;
    held = 0;
    left = 0;
    left_first = 0;
    left_both = 0;
    left_overlap = 0;
    started_late = 0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      next_period[channel] = period_t'($urandom);
      since_burst[channel] = 0;
      since_enable[channel] = 0;
    end
    enable = chan_mask_t'((1 << CHANNELS) - 1);
    valid = 1'b0;
    sample = '0;
    burst_start_valid = 1'b0;
    burst_start = '0;
    squelch_open = '0;
    // The squelch has a generator of its own, so the other stimulus stays as it was
    squelch_lfsr = 16'hACE1;
    ready = 1'b1;
    watch = 1'b0;
    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0, samples = 0; cycle < CYCLES; samples++) begin
      int   channel;
      int   spacing;
      logic fire;
      channel = samples % CHANNELS;
      spacing = 8 + $urandom % 8;
      // One sample of the next channel in turn
      @(negedge clk);
      valid = 1'b1;
      sample.channel = chan_t'(channel);
      sample.period = next_period[channel];
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        sample.lane[antenna].exponent = exponent_t'($urandom % 3);
        // Half scale, so that no interpolated symbol overflows
        sample.lane[antenna].i = MF_MANT_W'($signed(MF_MANT_W'($urandom)) >>> 1);
        sample.lane[antenna].q = MF_MANT_W'($signed(MF_MANT_W'($urandom)) >>> 1);
      end
      next_period[channel] = next_period[channel] + 1'b1;
      since_burst[channel]++;
      if (enable[channel]) since_enable[channel]++;
      else since_enable[channel] = 0;
      // After the sample is written, maybe a burst start on its channel. As
      // in the burst detector, a channel fires only once its floor has warmed
      // up for 128 samples after its enable or a reset, so a replay never
      // reaches back before the enable.
      // Some bursts come just after the acquisition of the last one, while
      // its stream replays, and some in a stall spell, where the stream
      // lags: either way it still has symbols to start after the new burst
      // start has opened its window.
      fire = since_enable[channel] > 130
             && ((since_burst[channel] > 110 && $urandom % (stall_left > 50 ? 3 : 30) == 0)
                 || (since_burst[channel] inside {[98 : 100]} && $urandom % 8 == 0)
                 || (since_burst[channel] > 10 && $urandom % 500 == 0));
      for (int step = 0; step < spacing; step++) begin
        if (step > 0) @(negedge clk);
        valid = (step == 0);
        burst_start_valid = fire && step == DETECT_DELAY;
        // The burst detector's squelch of the channel moves after its sample
        if (step == DETECT_DELAY) begin
          squelch_lfsr = {squelch_lfsr[14:0], squelch_lfsr[15] ^ squelch_lfsr[13]
                          ^ squelch_lfsr[12] ^ squelch_lfsr[10]};
          if (squelch_lfsr[3:0] == '0) squelch_open[channel] = !squelch_open[channel];
        end
        if (burst_start_valid) begin
          burst_start.channel = chan_t'(channel);
          burst_start.period = sample.period;
          burst_start.weights = random_weights();
          since_burst[channel] = 0;
        end
        watch = ($urandom % 4) != 0;
        // Short stalls of the symbol output, and now and then a spell of a
        // few hundred cycles, so that streams fall behind their samples and
        // a running stream still starts symbols after a new burst start.
        // Samples come faster here than the unit's input allows, which eats
        // into its stall margin, so no stall lasts more than 400 cycles.
        if (stall_left > 0) stall_left--;
        else if ($urandom % 1500 == 0) stall_left = 150 + $urandom % 251;
        ready = (stall_left == 0 && ($urandom % 4) != 0) || held == STALL_LIMIT;
        held = ready ? 0 : held + 1;
        // A channel is disabled now and then for a while, but not while
        // the read engine works on its symbol: the unit's own assertion
        // read_not_overwritten_a does not allow that
        if ($urandom % 20000 == 0) begin
          int victim;
          victim = $urandom % CHANNELS;
          if (!(u_props.u_timing.job_active_r && u_props.u_timing.job_channel_r == chan_t'(victim))
              && !(u_props.u_timing.issue && u_props.u_timing.pick == chan_t'(victim))) begin
            enable[victim] = 1'b0;
          end
        end
        if ($urandom % 3000 == 0) enable = chan_mask_t'((1 << CHANNELS) - 1);
        rst_n = (cycle + step) != CYCLES / 2;
      end
      cycle += spacing;
      // Reset also restarts the bursts
      if (!rst_n) begin
        for (int k = 0; k < CHANNELS; k++) begin
          since_burst[k]  = 0;
          since_enable[k] = 0;
        end
      end
    end
    $display("watched symbols left %0d: %0d burst start symbols, %0d with both antennas weighted,",
             left, left_first, left_both);
    $display("%0d after a newer burst start of their channel, %0d started after the next window opened",
             left_overlap, started_late);
    if (left < MIN_LEFT || left_first < MIN_FIRST || left_both < MIN_BOTH
        || left_overlap < MIN_OVERLAP || started_late < MIN_LATE) begin
      $display("FAIL: too few watched symbols of a kind");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
