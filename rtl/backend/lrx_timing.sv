// Timing recovery for all sixteen channels and both antennas. Every matched
// filter sample, with both lanes in one word, is written into its channel's
// 128-sample circular buffer and feeds the timing estimator. When an
// acquisition completes, the channel's symbol stream starts four symbols
// before the detection point: buffered symbols are replayed at full speed,
// and afterwards each symbol is interpolated as soon as its last support
// sample is written. Real-time symbols are started ahead of replays. After
// the acquisition every symbol moves with the newest sliding estimate. For the
// interference canceller each symbol also carries its net slip, the period it
// is due in, whether it came from the replay, and the squelch bit stored with
// its last support sample.

module lrx_timing
  import lrx_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  chan_mask_t   i_enable,
    input  logic         i_valid,
    input  mf_sample_t   i_sample,
    input  logic         i_burst_start_valid,
    input  burst_start_t i_burst_start,
    input  chan_mask_t   i_squelch_open,
    output chan_mask_t   o_acquiring,
    output logic         o_valid,
    output symbol_t      o_symbol,
    input  logic         i_ready
);

  localparam int BUFFER_LOG2 = 7;
  localparam int BUFFER_SAMPLES = 1 << BUFFER_LOG2;
  localparam int RAM_DEPTH = NUM_CHANNELS * BUFFER_SAMPLES;
  localparam int RAM_ADDR_W = CHAN_W + BUFFER_LOG2;
  localparam int MU_W = TIMING_W - 2;
  localparam int PRE_SAMPLES = 16;
  localparam int TAPS = 4;
  localparam int TAP_W = 2;
  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int REALTIME_SAMPLES = 4;
  localparam int HISTORY_LOG2 = 4;
  localparam int HISTORY = 1 << HISTORY_LOG2;
  localparam int POSITION_W = PERIOD_W + MU_W;

  localparam weights_t WEIGHTS_RESET = '{
      mask: antenna_mask_t'(1 << ANTENNA_A),
      shifted: 1'b0,
      shift: '0
  };

  // The canceller's fields sit above the others, so the low bits keep the
  // layout that the formal harness of the weights reads
  typedef logic signed [SLIP_W-1:0] slip_t;

  typedef struct packed {
    slip_t    slip;
    period_t  ready;
    logic     replay;
    chan_t    channel;
    logic     burst_start;
    period_t  period;
    timing_t  timing;
    weights_t weights;
  } job_meta_t;

  typedef struct packed {
    logic      squelch;
    job_meta_t job;
  } meta_t;

  localparam int META_W = $bits(meta_t);
  localparam int SYMBOL_W = $bits(symbol_t);

  // Both antennas' lanes share one word and one address, with the squelch
  // state that the burst detector showed when the sample was written
  typedef mf_lane_t [NUM_ANTENNAS-1:0] lanes_t;

  typedef struct packed {
    logic   squelch;
    lanes_t lane;
  } word_t;

  localparam int WORD_W = $bits(word_t);
  typedef logic [NUM_ANTENNAS-1:0][1:0][SQUARE_SUM_W-1:0] squares_t;

  // Input stages: read the old word, then write the new one
  logic                          in_valid_r;
  mf_sample_t                    in_sample_r;
  logic                          in_clear_r;
  weights_t                      in_weights_r;
  logic                          write_valid_r;
  mf_sample_t                    write_sample_r;
  logic                          write_clear_r;
  weights_t                      write_weights_r;
  logic                          in_accept;

  // RAM port
  logic                          ram_en;
  logic                          ram_we;
  logic       [  RAM_ADDR_W-1:0] ram_addr;
  word_t                         ram_wdata;
  word_t                         ram_rdata;
  logic                          port_busy;

  // Per-channel state
  period_t                       newest_r                 [NUM_CHANNELS];
  chan_mask_t                    written_r;
  chan_mask_t                    pending_r;
  chan_mask_t                    estimate_wait_r;
  period_t                       start_period_r           [NUM_CHANNELS];
  weights_t                      start_weights_r          [NUM_CHANNELS];
  weights_t                      window_weights_r         [NUM_CHANNELS];
  chan_mask_t                    run_r;
  chan_mask_t                    stop_r;
  period_t                       stop_period_r            [NUM_CHANNELS];
  period_t                       base_r                   [NUM_CHANNELS];
  logic       [        MU_W-1:0] mu_r                     [NUM_CHANNELS];
  timing_t                       timing_r                 [NUM_CHANNELS];
  weights_t                      weights_r                [NUM_CHANNELS];
  chan_mask_t                    first_r;

  // Canceller fields: net slip, base of the last symbol, replay still running
  slip_t                         slip_r                   [NUM_CHANNELS];
  period_t                       last_base_r              [NUM_CHANNELS];
  chan_mask_t                    replay_r;
  slip_t                         slip_nxt                 [NUM_CHANNELS];
  period_t                       ready_period_nxt         [NUM_CHANNELS];
  chan_mask_t                    replay_nxt;

  // Estimator result
  logic                          estimate_valid;
  logic                          estimate_acquired;
  chan_mask_t                    estimator_acquiring;
  chan_t                         estimate_channel;
  period_t                       estimate_period;
  timing_t                       estimate_timing;
  logic                          estimate_accept;
  logic                          track_accept;
  period_t                       track_to_stop;

  // Tracking: estimate history and the position of the next symbol
  period_t                       acquired_period_r        [NUM_CHANNELS];
  period_t                       estimated_r              [NUM_CHANNELS];
  timing_t                       history_r                [NUM_CHANNELS] [HISTORY];
  chan_mask_t                    resolved_r;
  chan_mask_t                    tracking_r;
  logic                          resolve_check_r;
  logic                          track_resolve;
  logic                          history_resolve;
  logic                          trivial_resolve;
  period_t                       resolve_from_acquisition;
  logic                          before_acquisition;
  period_t                       resolve_age;
  logic       [  POSITION_W-1:0] track_position;
  logic       [  POSITION_W-1:0] history_position;
  timing_t                       history_timing;
  period_t                       first_base;
  logic       [             1:0] grid_offset;

  // Scheduler
  chan_mask_t                    ready_r;
  chan_mask_t                    realtime_r;
  chan_mask_t                    ready_nxt;
  chan_mask_t                    realtime_nxt;
  chan_t                         rr_realtime_r;
  chan_t                         rr_replay_r;
  chan_t                         pick_realtime;
  chan_t                         pick_replay;
  logic                          found_realtime;
  logic                          found_replay;
  chan_t                         pick;
  logic                          issue;
  logic                          engine_free;
  logic       [FIFO_COUNT_W-1:0] in_flight_r;
  logic       [FIFO_COUNT_W-1:0] fifo_level;
  logic       [  FIFO_COUNT_W:0] occupancy;
  logic                          credit;

  // Read engine
  logic                          job_active_r;
  chan_t                         job_channel_r;
  period_t                       job_base_r;
  logic       [        MU_W-1:0] job_mu_r;
  job_meta_t                     job_meta_r;
  logic       [         TAP_W:0] job_reads_r;
  logic                          capture_r;
  logic       [       TAP_W-1:0] capture_tap_r;
  lanes_t                        taps_r                   [        TAPS];
  logic                          engine_read;
  period_t                       read_period;
  logic                          last_capture;

  // Interpolator and output
  logic                          farrow_valid;
  lanes_t                        farrow_taps              [        TAPS];
  meta_t                         farrow_in_meta;
  logic                          farrow_out_valid;
  sym_lane_t  [NUM_ANTENNAS-1:0] farrow_lane;
  squares_t                      farrow_square;
  meta_t                         farrow_meta;
  symbol_t                       farrow_symbol;
  logic                          push;
  symbol_t                       push_symbol;
  logic                          fifo_full;
  logic                          fifo_empty;
  logic       [    SYMBOL_W-1:0] fifo_head;
  logic                          pop;

  // Input stages
  assign in_accept = i_valid && i_enable[i_sample.channel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r    <= 1'b0;
      write_valid_r <= 1'b0;
    end else begin
      in_valid_r    <= in_accept;
      write_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    in_sample_r <= i_sample;
    in_clear_r <= pending_r[i_sample.channel];
    in_weights_r <= pending_r[i_sample.channel] ? start_weights_r[i_sample.channel]
                                                : window_weights_r[i_sample.channel];
    write_sample_r <= in_sample_r;
    write_clear_r <= in_clear_r;
    write_weights_r <= in_weights_r;
  end

  // RAM port: the input sample's read and write always win
  assign port_busy   = in_valid_r || write_valid_r;
  assign engine_read = job_active_r && job_reads_r != (TAP_W + 1)'(TAPS) && !port_busy;
  assign read_period = job_base_r + period_t'(job_reads_r) - 1'b1;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {job_channel_r, read_period[BUFFER_LOG2-1:0]};
    ram_wdata = '{squelch: i_squelch_open[write_sample_r.channel], lane: write_sample_r.lane};
    if (in_valid_r) begin
      ram_en   = 1'b1;
      ram_addr = {in_sample_r.channel, in_sample_r.period[BUFFER_LOG2-1:0]};
    end else if (write_valid_r) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = {write_sample_r.channel, write_sample_r.period[BUFFER_LOG2-1:0]};
    end else if (engine_read) begin
      ram_en = 1'b1;
    end
  end

  lrx_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Estimator
  lrx_timing_estimator u_estimator (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (i_enable),
      .i_valid    (write_valid_r),
      .i_sample   (write_sample_r),
      .i_clear    (write_clear_r),
      .i_weights  (write_weights_r),
      .i_old_lane (ram_rdata.lane),
      .o_valid    (estimate_valid),
      .o_acquired (estimate_acquired),
      .o_acquiring(estimator_acquiring),
      .o_channel  (estimate_channel),
      .o_period   (estimate_period),
      .o_timing   (estimate_timing)
  );

  // First symbol: four symbols before the detection point, on the estimated grid
  assign grid_offset = estimate_timing[TIMING_W-1-:2] - start_period_r[estimate_channel][1:0];
  assign first_base = start_period_r[estimate_channel] - period_t'(PRE_SAMPLES)
                      + period_t'(grid_offset);
  assign estimate_accept = estimate_valid && estimate_acquired && estimate_wait_r[estimate_channel]
                           && i_enable[estimate_channel]
                           && !(i_burst_start_valid && i_burst_start.channel == estimate_channel);

  // Sliding estimates of a running stream, up to its end rule
  assign track_to_stop = stop_period_r[estimate_channel] - estimate_period;
  assign track_accept = estimate_valid && !estimate_acquired && i_enable[estimate_channel]
                        && run_r[estimate_channel]
                        && (!stop_r[estimate_channel] || !track_to_stop[PERIOD_W-1]);

  // The next symbol's position moves by the step from the estimate in use to
  // the estimate of the window ending at its nominal base sample. A jump of
  // more than half a symbol reads as the short way round.
  function automatic logic [POSITION_W-1:0] moved(period_t base, logic [MU_W-1:0] mu, timing_t from,
                                                  timing_t to);
    timing_t step;
    step = to - from;
    return {base, mu} + {{(POSITION_W - TIMING_W) {step[TIMING_W-1]}}, step};
  endfunction

  // Estimate arriving now for the nominal base of an unresolved channel
  assign track_resolve = track_accept && !resolved_r[estimate_channel]
                         && base_r[estimate_channel] == estimate_period;
  assign track_position = moved(
      base_r[estimate_channel], mu_r[estimate_channel], timing_r[estimate_channel], estimate_timing
  );

  // The cycle after a start: resolve from the acquisition or the history
  assign resolve_from_acquisition = base_r[job_channel_r] - acquired_period_r[job_channel_r];
  assign resolve_age = estimated_r[job_channel_r] - base_r[job_channel_r];
  assign before_acquisition = resolve_from_acquisition[PERIOD_W-1]
                              || resolve_from_acquisition == '0;
  assign trivial_resolve = resolve_check_r && !resolved_r[job_channel_r]
                           && !tracking_r[job_channel_r] && before_acquisition;
  assign history_resolve = resolve_check_r && !resolved_r[job_channel_r] && !trivial_resolve
                           && !resolve_age[PERIOD_W-1];
  assign history_timing = history_r[job_channel_r][base_r[job_channel_r][HISTORY_LOG2-1:0]];
  assign history_position = moved(
      base_r[job_channel_r], mu_r[job_channel_r], timing_r[job_channel_r], history_timing
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolve_check_r <= 1'b0;
    end else begin
      resolve_check_r <= issue;
    end
  end

  // Channel state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r       <= '0;
      pending_r       <= '0;
      estimate_wait_r <= '0;
      run_r           <= '0;
      stop_r          <= '0;
      first_r         <= '0;
      resolved_r      <= '0;
      tracking_r      <= '0;
      replay_r        <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        slip_r[channel]            <= '0;
        last_base_r[channel]       <= '0;
        acquired_period_r[channel] <= '0;
        estimated_r[channel]       <= '0;
        newest_r[channel]          <= '0;
        start_period_r[channel]    <= '0;
        start_weights_r[channel]   <= WEIGHTS_RESET;
        window_weights_r[channel]  <= WEIGHTS_RESET;
        stop_period_r[channel]     <= '0;
        base_r[channel]            <= '0;
        mu_r[channel]              <= '0;
        timing_r[channel]          <= '0;
        weights_r[channel]         <= WEIGHTS_RESET;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          written_r[channel]       <= 1'b0;
          pending_r[channel]       <= 1'b0;
          estimate_wait_r[channel] <= 1'b0;
          run_r[channel]           <= 1'b0;
          stop_r[channel]          <= 1'b0;
          first_r[channel]         <= 1'b0;
          resolved_r[channel]      <= 1'b0;
          tracking_r[channel]      <= 1'b0;
          replay_r[channel]        <= 1'b0;
        end else begin
          // Sample written
          if (write_valid_r && write_sample_r.channel == chan_t'(channel)) begin
            newest_r[channel]  <= write_sample_r.period;
            written_r[channel] <= 1'b1;
          end

          // A pending burst start is applied to the next sample, which opens a
          // window with the burst's weights
          if (in_accept && i_sample.channel == chan_t'(channel) && pending_r[channel]) begin
            pending_r[channel]        <= 1'b0;
            estimate_wait_r[channel]  <= 1'b1;
            window_weights_r[channel] <= start_weights_r[channel];
          end

          // Symbol started, the next one is at its nominal place until resolved
          if (issue && pick == chan_t'(channel)) begin
            base_r[channel]      <= base_r[channel] + period_t'(SAMPLES_PER_SYMBOL);
            first_r[channel]     <= 1'b0;
            resolved_r[channel]  <= 1'b0;
            slip_r[channel]      <= slip_nxt[channel];
            last_base_r[channel] <= base_r[channel];
            replay_r[channel]    <= replay_nxt[channel];
          end

          if (job_channel_r == chan_t'(channel)) begin
            if (trivial_resolve) begin
              resolved_r[channel] <= 1'b1;
            end else if (history_resolve) begin
              resolved_r[channel] <= 1'b1;
              tracking_r[channel] <= 1'b1;
              base_r[channel]     <= history_position[POSITION_W-1-:PERIOD_W];
              mu_r[channel]       <= history_position[MU_W-1:0];
              timing_r[channel]   <= history_timing;
            end
          end

          // Sliding estimate
          if (track_accept && estimate_channel == chan_t'(channel)) begin
            history_r[channel][estimate_period[HISTORY_LOG2-1:0]] <= estimate_timing;
            estimated_r[channel] <= estimate_period;
            if (track_resolve) begin
              resolved_r[channel] <= 1'b1;
              tracking_r[channel] <= 1'b1;
              base_r[channel]     <= track_position[POSITION_W-1-:PERIOD_W];
              mu_r[channel]       <= track_position[MU_W-1:0];
              timing_r[channel]   <= estimate_timing;
            end
          end

          // Acquisition complete
          if (estimate_accept && estimate_channel == chan_t'(channel)) begin
            estimate_wait_r[channel]                              <= 1'b0;
            run_r[channel]                                        <= 1'b1;
            replay_r[channel]                                     <= 1'b1;
            stop_r[channel]                                       <= 1'b0;
            first_r[channel]                                      <= 1'b1;
            resolved_r[channel]                                   <= 1'b1;
            tracking_r[channel]                                   <= 1'b0;
            acquired_period_r[channel]                            <= estimate_period;
            estimated_r[channel]                                  <= estimate_period;
            history_r[channel][estimate_period[HISTORY_LOG2-1:0]] <= estimate_timing;
            base_r[channel]                                       <= first_base;
            mu_r[channel]                                         <= estimate_timing[MU_W-1:0];
            timing_r[channel]                                     <= estimate_timing;
            weights_r[channel]                                    <= window_weights_r[channel];
          end

          // Burst start: end the running stream at its period
          if (i_burst_start_valid && i_burst_start.channel == chan_t'(channel)) begin
            pending_r[channel]       <= 1'b1;
            estimate_wait_r[channel] <= 1'b0;
            start_period_r[channel]  <= i_burst_start.period;
            start_weights_r[channel] <= i_burst_start.weights;
            if (run_r[channel] && !stop_r[channel]) begin
              stop_r[channel]        <= 1'b1;
              stop_period_r[channel] <= i_burst_start.period;
            end
          end
        end
      end
    end
  end

  // Canceller fields of each channel's next symbol. A replay symbol is due
  // at the replay bound, the acquired period plus the replay wait. During a
  // replay the bound is at most 120 periods ahead, and a base moves by six at
  // most, so the first base at or past the bound is 0 to 5 periods beyond it
  // and the modulo difference cannot be mistaken.
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      period_t step;
      period_t bound;
      period_t left;
      step = base_r[channel] - last_base_r[channel] - period_t'(SAMPLES_PER_SYMBOL);
      bound = acquired_period_r[channel] + period_t'(CANCEL_REPLAY_WAIT);
      left = bound - base_r[channel] - period_t'(CANCEL_READY_LAG);
      slip_nxt[channel] = first_r[channel] ? '0 : slip_r[channel] + $signed(step);
      replay_nxt[channel] = replay_r[channel] && left != '0 && !left[PERIOD_W-1];
      ready_period_nxt[channel] = replay_nxt[channel] ? bound
                                  : base_r[channel] + period_t'(CANCEL_READY_LAG);
    end
  end

  // Ready flags, one cycle old
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      period_t last_support;
      period_t age;
      period_t to_stop;
      last_support = base_r[channel] + period_t'(2);
      age = newest_r[channel] - last_support;
      to_stop = stop_period_r[channel] - last_support;
      ready_nxt[channel] = i_enable[channel] && run_r[channel] && resolved_r[channel]
                           && written_r[channel]
                           && !age[PERIOD_W-1] && (!stop_r[channel] || !to_stop[PERIOD_W-1]);
      realtime_nxt[channel] = ready_nxt[channel] && age < period_t'(REALTIME_SAMPLES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r    <= '0;
      realtime_r <= '0;
    end else begin
      ready_r    <= ready_nxt & ~(issue ? chan_mask_t'(1) << pick : '0);
      realtime_r <= realtime_nxt & ~(issue ? chan_mask_t'(1) << pick : '0);
    end
  end

  // Round-robin pick, real time first
  always_comb begin
    pick_realtime  = rr_realtime_r;
    pick_replay    = rr_replay_r;
    found_realtime = 1'b0;
    found_replay   = 1'b0;
    for (int offset = NUM_CHANNELS - 1; offset >= 0; offset--) begin
      chan_t candidate;
      candidate = rr_realtime_r + chan_t'(offset);
      if (realtime_r[candidate]) begin
        pick_realtime  = candidate;
        found_realtime = 1'b1;
      end
      candidate = rr_replay_r + chan_t'(offset);
      if (ready_r[candidate]) begin
        pick_replay  = candidate;
        found_replay = 1'b1;
      end
    end
  end

  assign pick = found_realtime ? pick_realtime : pick_replay;
  assign occupancy = {1'b0, in_flight_r} + {1'b0, fifo_level};
  assign credit = occupancy < (FIFO_COUNT_W + 1)'(FIFO_DEPTH);
  assign last_capture = capture_r && capture_tap_r == TAP_W'(TAPS - 1);
  assign engine_free = !job_active_r || last_capture;
  assign issue = engine_free && credit && (found_realtime || found_replay);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_realtime_r <= '0;
      rr_replay_r   <= '0;
    end else if (issue) begin
      if (found_realtime) begin
        rr_realtime_r <= pick + 1'b1;
      end else begin
        rr_replay_r <= pick + 1'b1;
      end
    end
  end

  // Read engine: four reads per symbol, suspended while the input holds the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      job_reads_r  <= '0;
      capture_r    <= 1'b0;
    end else begin
      capture_r <= engine_read;
      if (issue) begin
        job_active_r <= 1'b1;
        job_reads_r  <= '0;
      end else if (last_capture) begin
        job_active_r <= 1'b0;
      end else if (engine_read) begin
        job_reads_r <= job_reads_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    capture_tap_r <= job_reads_r[TAP_W-1:0];
    if (capture_r) begin
      taps_r[capture_tap_r] <= ram_rdata.lane;
    end
    if (issue) begin
      job_channel_r          <= pick;
      job_base_r             <= base_r[pick];
      job_mu_r               <= mu_r[pick];
      job_meta_r.channel     <= pick;
      job_meta_r.burst_start <= first_r[pick];
      job_meta_r.period      <= base_r[pick];
      job_meta_r.timing      <= timing_r[pick];
      job_meta_r.weights     <= weights_r[pick];
      job_meta_r.slip        <= slip_nxt[pick];
      job_meta_r.ready       <= ready_period_nxt[pick];
      job_meta_r.replay      <= replay_nxt[pick];
    end
  end

  // Interpolator input: the last tap comes straight from the RAM
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      farrow_taps[tap] = (tap == TAPS - 1) ? ram_rdata.lane : taps_r[tap];
    end
  end

  // The last support sample's squelch bit comes with the last tap
  assign farrow_valid   = last_capture;
  assign farrow_in_meta = '{squelch: ram_rdata.squelch, job: job_meta_r};

  lrx_farrow #(
      .MU_W  (MU_W),
      .META_W(META_W)
  ) u_farrow (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(farrow_valid),
      .i_taps (farrow_taps),
      .i_mu   (job_mu_r),
      .i_meta (farrow_in_meta),
      .o_valid(farrow_out_valid),
      .o_lane (farrow_lane),
      .o_square(farrow_square),
      .o_meta (farrow_meta)
  );

  // Running power of both antennas
  assign farrow_symbol.channel     = farrow_meta.job.channel;
  assign farrow_symbol.burst_start = farrow_meta.job.burst_start;
  assign farrow_symbol.period      = farrow_meta.job.period;
  assign farrow_symbol.lane        = farrow_lane;
  assign farrow_symbol.timing      = farrow_meta.job.timing;
  assign farrow_symbol.power       = '0;
  assign farrow_symbol.weights     = farrow_meta.job.weights;
  assign farrow_symbol.slip        = farrow_meta.job.slip;
  assign farrow_symbol.ready       = farrow_meta.job.ready;
  assign farrow_symbol.replay      = farrow_meta.job.replay;
  assign farrow_symbol.squelch     = farrow_meta.squelch;

  lrx_timing_power u_power (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (farrow_out_valid),
      .i_symbol(farrow_symbol),
      .i_square(farrow_square),
      .o_valid (push),
      .o_symbol(push_symbol)
  );

  // Credits: symbols started and not yet in the FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + FIFO_COUNT_W'(issue) - FIFO_COUNT_W'(push);
    end
  end

  assign pop = o_valid && i_ready;

  lrx_fifo #(
      .WIDTH(SYMBOL_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (push_symbol),
      .o_full (fifo_full),
      .i_pop  (pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_level)
  );

  assign o_valid = !fifo_empty;

  // From a burst start until its acquisition point, for the canceller's step
  assign o_acquiring = pending_r | estimator_acquiring;
  assign o_symbol = symbol_t'(fifo_head);

`ifndef SYNTHESIS
  period_t    read_age;
  chan_mask_t lagging;
  assign read_age = newest_r[job_channel_r] - read_period;

  // A stream whose next symbol is 125 or more samples behind is about to lose
  // its oldest support sample. The band check cannot be skipped, because the
  // lag moves by one sample per write.
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      period_t last_support;
      period_t age;
      period_t to_stop;
      last_support = base_r[channel] + period_t'(2);
      age = newest_r[channel] - last_support;
      to_stop = stop_period_r[channel] - last_support;
      lagging[channel] = i_enable[channel] && run_r[channel] && written_r[channel]
                         && (!stop_r[channel] || !to_stop[PERIOD_W-1])
                         && age > period_t'(BUFFER_SAMPLES - 4) && age < period_t'(256 - 8);
    end
  end

  history_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   history_resolve |-> resolve_age < period_t'(HISTORY))
  else $error("lrx_timing: the estimate for a symbol left the history");

  resolve_exclusive_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   track_resolve |-> !((trivial_resolve || history_resolve)
                                       && job_channel_r == estimate_channel))
  else $error("lrx_timing: two resolutions of one symbol position");

  stream_not_lapped_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lagging == '0)
  else $error("lrx_timing: a stream fell a buffer length behind its samples");

  input_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> !in_valid_r && !write_valid_r)
  else $error("lrx_timing: sample arrived while the previous one holds the RAM port");

  consecutive_periods_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_accept && written_r[i_sample.channel] && !in_valid_r && !write_valid_r
                   |-> i_sample.period == newest_r[i_sample.channel] + 1'b1)
  else $error("lrx_timing: samples of a channel with non-consecutive periods");

  // A job whose channel has been disabled since its issue finds that
  // channel's history cleared, and its symbol is dropped downstream
  logic job_kept_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || issue) begin
      job_kept_r <= 1'b1;
    end else if (job_active_r && !i_enable[job_channel_r]) begin
      job_kept_r <= 1'b0;
    end
  end

  read_not_overwritten_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   engine_read && job_kept_r && i_enable[job_channel_r]
                   |-> written_r[job_channel_r] && !read_age[PERIOD_W-1])
  else $error("lrx_timing: interpolator read a sample that was already overwritten");

  fifo_no_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full)
  else $error("lrx_timing: symbol FIFO overflow");

  credit_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   occupancy <= (FIFO_COUNT_W + 1)'(FIFO_DEPTH))
  else $error("lrx_timing: symbols in flight exceed the FIFO room");

  // Both lanes of a written word come from one input sample, and the word
  // lands at that sample's channel and period, where its old word was read
  word_from_one_sample_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> $past(
      in_accept, 2
  ) && ram_wdata.lane == $past(
      i_sample.lane, 2
  ) && ram_addr == {$past(
      i_sample.channel, 2
  ), $past(
      i_sample.period[BUFFER_LOG2-1:0], 2
  )} && $past(
      ram_en && !ram_we
  ) && ram_addr == $past(
      ram_addr
  ))
  else $error("lrx_timing: written word is not one input sample at its own address");

  // Weights change only at an acquisition and stay the same on every symbol of a burst
  chan_mask_t pushed_r;
  weights_t   pushed_weights_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
    end else if (push) begin
      pushed_r[push_symbol.channel]         <= 1'b1;
      pushed_weights_r[push_symbol.channel] <= push_symbol.weights;
    end
  end

  burst_weights_fixed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && !push_symbol.burst_start && pushed_r[push_symbol.channel]
                   |-> push_symbol.weights == pushed_weights_r[push_symbol.channel])
  else $error("lrx_timing: weights changed within a burst");

  logic       settled_r;
  chan_mask_t accepted_r;
  weights_t   weights_before_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    settled_r        <= i_rst_n;
    accepted_r       <= estimate_accept ? chan_mask_t'(1) << estimate_channel : '0;
    weights_before_r <= weights_r;
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel_checks
    weights_only_at_acquisition_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     settled_r && !accepted_r[channel]
                     |-> weights_r[channel] == weights_before_r[channel])
    else $error("lrx_timing: stream weights changed outside an acquisition");
  end

  output_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_symbol
  ))
  else $error("lrx_timing: symbol changed while stalled");

  // Output stall rule, counted in samples of each channel because the
  // history and the buffer age by samples. A longer stall can let a replay
  // fall out of the history, and history_kept_a would then fire only later,
  // at the stream's next resolve.
  localparam int STALL_SAMPLES = 10;
  localparam int STALL_COUNT_W = $clog2(STALL_SAMPLES + 1);

  logic                     stalled;
  logic [STALL_COUNT_W-1:0] stall_samples_r[NUM_CHANNELS];

  assign stalled = o_valid && !i_ready;

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!i_rst_n || !stalled) begin
        stall_samples_r[channel] <= '0;
      end else if (in_accept && i_sample.channel == chan_t'(channel)
                   && stall_samples_r[channel] != STALL_COUNT_W'(STALL_SAMPLES)) begin
        stall_samples_r[channel] <= stall_samples_r[channel] + 1'b1;
      end
    end
  end

  output_stall_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stalled && in_accept
                   |-> stall_samples_r[i_sample.channel] != STALL_COUNT_W'(STALL_SAMPLES))
  else
    $error(
        "lrx_timing: symbol output stalled over more than %0d samples of channel %0d",
        STALL_SAMPLES,
        i_sample.channel
    );

  // Canceller fields of each pushed symbol against the channel's previous one
  period_t    pushed_period_r [NUM_CHANNELS];
  slip_t      pushed_slip_r   [NUM_CHANNELS];
  period_t    replay_bound_r  [NUM_CHANNELS];
  chan_mask_t pushed_replay_r;
  chan_mask_t replay_ended_r;
  period_t    push_step;
  period_t    push_lead;
  period_t    push_past_bound;

  assign push_step = push_symbol.period - pushed_period_r[push_symbol.channel]
                     - period_t'(SAMPLES_PER_SYMBOL);
  assign push_lead = push_symbol.ready - push_symbol.period - period_t'(CANCEL_READY_LAG);
  assign push_past_bound = push_symbol.period + period_t'(CANCEL_READY_LAG)
                           - replay_bound_r[push_symbol.channel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_replay_r <= '0;
      replay_ended_r  <= '0;
    end else if (push) begin
      pushed_period_r[push_symbol.channel] <= push_symbol.period;
      pushed_slip_r[push_symbol.channel]   <= push_symbol.slip;
      pushed_replay_r[push_symbol.channel] <= push_symbol.replay;
      replay_ended_r[push_symbol.channel]  <= !push_symbol.replay;
      if (push_symbol.replay) begin
        replay_bound_r[push_symbol.channel] <= push_symbol.ready;
      end
    end
  end

  first_slip_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && push_symbol.burst_start |-> push_symbol.slip == '0)
  else $error("lrx_timing: burst start symbol with a slip");

  slip_follows_base_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && !push_symbol.burst_start && pushed_r[push_symbol.channel]
                   |-> push_symbol.slip == pushed_slip_r[push_symbol.channel] + $signed(
      push_step
  ))
  else
    $error(
        "lrx_timing: slip of channel %0d moved other than by the base step less 4",
        push_symbol.channel
    );

  ready_after_base_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !push_lead[PERIOD_W-1])
  else $error("lrx_timing: symbol due before its base plus %0d", CANCEL_READY_LAG);

  replay_before_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && push_symbol.replay |-> push_lead != '0)
  else $error("lrx_timing: replay symbol at or past its replay bound");

  live_ready_at_lag_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && !push_symbol.replay |-> push_lead == '0)
  else $error("lrx_timing: symbol after the replay not due at its base plus %0d", CANCEL_READY_LAG);

  replay_starts_burst_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && push_symbol.burst_start |-> push_symbol.replay)
  else $error("lrx_timing: burst start symbol outside the replay");

  replay_bound_fixed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && push_symbol.replay && !push_symbol.burst_start
                   |-> pushed_replay_r[push_symbol.channel]
                   && push_symbol.ready == replay_bound_r[push_symbol.channel])
  else $error("lrx_timing: replay of channel %0d resumed or moved its bound", push_symbol.channel);

  replay_ends_at_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push && !push_symbol.replay && !push_symbol.burst_start
                   && pushed_r[push_symbol.channel] && !replay_ended_r[push_symbol.channel]
                   |-> !push_past_bound[PERIOD_W-1])
  else $error("lrx_timing: replay of channel %0d ended before its bound", push_symbol.channel);

  // Stored squelch bits, one per buffer word, and the one read for the last tap
  logic                   stored_squelch_r  [NUM_CHANNELS][BUFFER_SAMPLES];
  logic                   stored_valid_r    [NUM_CHANNELS][BUFFER_SAMPLES];
  logic [BUFFER_LOG2-1:0] last_support_slot;
  logic                   read_squelch;

  assign last_support_slot = job_base_r[BUFFER_LOG2-1:0] + BUFFER_LOG2'(2);
  assign read_squelch = stored_squelch_r[job_channel_r][last_support_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int slot = 0; slot < BUFFER_SAMPLES; slot++) begin
          stored_valid_r[channel][slot] <= 1'b0;
        end
      end
    end else if (ram_we) begin
      stored_squelch_r[write_sample_r.channel][write_sample_r.period[BUFFER_LOG2-1:0]] <=
          i_squelch_open[write_sample_r.channel];
      stored_valid_r[write_sample_r.channel][write_sample_r.period[BUFFER_LOG2-1:0]] <= 1'b1;
    end
  end

  last_tap_squelch_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   last_capture && job_kept_r && i_enable[job_channel_r]
                   && stored_valid_r[job_channel_r][last_support_slot]
                   |-> ram_rdata.squelch == read_squelch)
  else $error("lrx_timing: last support sample read with another squelch bit than stored");

  // Interpolator and power stages between the last tap and the FIFO
  localparam int SQUELCH_LATENCY = 8;

  token_squelch_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> $past(
      farrow_valid, SQUELCH_LATENCY
  ) && push_symbol.squelch == $past(
      ram_rdata.squelch, SQUELCH_LATENCY
  ))
  else $error("lrx_timing: symbol squelch is not its last support sample's bit");
`endif

endmodule
