// Symbols of lrx_timing carry the weights of the burst start that began their
// stream. A reference keeps each channel's latest burst-start weights and
// copies them at the acquisition, and a freely chosen symbol must then leave
// in start order, flagged as first exactly when it is, with those weights.
module lrx_timing_weights_formal
  import lrx_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input chan_mask_t   i_enable,
    input logic         i_valid,
    input mf_sample_t   i_sample,
    input logic         i_burst_start_valid,
    input burst_start_t i_burst_start,
    input chan_mask_t   i_squelch_open,
    input logic         i_ready,
    input logic         i_watch,
    // Estimator outputs, read by the stand-in estimator of the proof only
    input logic         i_estimate_valid,
    input logic         i_estimate_acquired,
    input chan_mask_t   i_estimate_acquiring,
    input chan_t        i_estimate_channel,
    input period_t      i_estimate_period,
    input timing_t      i_estimate_timing
);

  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FARROW_STAGES = 6;
  localparam weights_t WEIGHTS_RESET = '{mask: antenna_mask_t'(1 << ANTENNA_A), shifted: 1'b0,
                                         shift: '0};

  // The fields that ride with a symbol through the interpolator, in the
  // order of lrx_timing's job_meta_t
  typedef struct packed {
    chan_t    channel;
    logic     burst_start;
    period_t  period;
    timing_t  timing;
    weights_t weights;
  } meta_t;

  // Watched symbol: started, in the read engine, in interpolator stage k, in
  // power stage k, or in the output FIFO
  localparam logic [3:0] WATCH_NONE = 4'd0;
  localparam logic [3:0] WATCH_JOB = 4'd1;
  localparam logic [3:0] WATCH_FARROW = 4'd2;  // 2 to 7
  localparam logic [3:0] WATCH_POWER = 4'd8;  // 8 and 9
  localparam logic [3:0] WATCH_FIFO = 4'd10;

  // Samples come at least three cycles apart, as the RAM port needs
  logic [1:0] recent_r;
  logic       sample_valid;

  assign sample_valid = i_valid && recent_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_r <= '0;
    end else begin
      recent_r <= {recent_r[0], sample_valid};
    end
  end

  logic    out_valid;
  symbol_t out_symbol;
  logic    pop;

  lrx_timing u_timing (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_valid            (sample_valid),
      .i_sample           (i_sample),
      .i_burst_start_valid(i_burst_start_valid),
      .i_burst_start      (i_burst_start),
      .i_squelch_open     (i_squelch_open),
      .o_acquiring        (),
      .o_valid            (out_valid),
      .o_symbol           (out_symbol),
      .i_ready            (i_ready)
  );

  assign pop = out_valid && i_ready;

  // Reference: weights of the latest burst start of each channel, the
  // weights of its stream, and whether the stream has started a symbol yet
  weights_t   event_weights_r [NUM_CHANNELS];
  weights_t   stream_weights_r[NUM_CHANNELS];
  chan_mask_t stream_first_r;
  logic       acquire;
  chan_t      acquire_channel;
  logic       start;
  chan_t      start_channel;

  assign acquire = u_timing.estimate_accept;
  assign acquire_channel = u_timing.estimate_channel;
  assign start = u_timing.issue;
  assign start_channel = u_timing.pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_first_r <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        event_weights_r[channel]  <= WEIGHTS_RESET;
        stream_weights_r[channel] <= WEIGHTS_RESET;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          // A disabled channel takes no burst start and ends its stream
          stream_first_r[channel] <= 1'b0;
        end else begin
          if (start && start_channel == chan_t'(channel)) begin
            stream_first_r[channel] <= 1'b0;
          end
          if (acquire && acquire_channel == chan_t'(channel)) begin
            stream_first_r[channel]   <= 1'b1;
            stream_weights_r[channel] <= event_weights_r[channel];
          end
          if (i_burst_start_valid && i_burst_start.channel == chan_t'(channel)) begin
            event_weights_r[channel] <= i_burst_start.weights;
          end
        end
      end
    end
  end

  // The watched symbol and what it must carry
  logic         [             3:0] watch_state_r;
  chan_t                           watch_channel_r;
  logic                            watch_first_r;
  weights_t                        watch_weights_r;
  logic         [FIFO_COUNT_W-1:0] watch_ahead_r;
  logic                            watch_pick;
  logic                            watch_at_head;
  logic                            watch_leaves;

  assign watch_pick = start && i_watch && watch_state_r == WATCH_NONE;
  assign watch_at_head = watch_state_r == WATCH_FIFO && watch_ahead_r == '0;
  assign watch_leaves = watch_at_head && pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_state_r <= WATCH_NONE;
    end else begin
      case (watch_state_r)
        WATCH_NONE: begin
          if (watch_pick) begin
            watch_state_r   <= WATCH_JOB;
            watch_channel_r <= start_channel;
            watch_first_r   <= stream_first_r[start_channel];
            watch_weights_r <= stream_weights_r[start_channel];
          end
        end
        WATCH_JOB: begin
          if (u_timing.last_capture) watch_state_r <= WATCH_FARROW;
        end
        WATCH_FIFO: begin
          if (pop) begin
            if (watch_ahead_r == '0) watch_state_r <= WATCH_NONE;
            else watch_ahead_r <= watch_ahead_r - 1'b1;
          end
        end
        default: begin
          // Interpolator and power stages move on every cycle; the symbol
          // joins the FIFO behind every symbol left in it
          if (watch_state_r == WATCH_POWER + 4'd1) begin
            watch_state_r <= WATCH_FIFO;
            watch_ahead_r <= u_timing.u_fifo.count_r - FIFO_COUNT_W'(pop);
          end else begin
            watch_state_r <= watch_state_r + 4'd1;
          end
        end
      endcase
    end
  end

  // Property terms
  logic carries_stream;
  logic issued_as_stream;

  assign carries_stream = out_valid && out_symbol.channel == watch_channel_r
                          && out_symbol.burst_start == watch_first_r
                          && out_symbol.weights == watch_weights_r;
  assign issued_as_stream = u_timing.weights_r[start_channel] == stream_weights_r[start_channel]
                            && u_timing.first_r[start_channel] == stream_first_r[start_channel];

  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

`ifdef FORMAL
  initial past_valid_r = 1'b0;

  // Start in reset
  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      // The properties
      if (start) assert (issued_as_stream);
      if (watch_at_head) assert (carries_stream);
    end
  end

`ifndef LRX_PROPERTIES_ONLY
  // Strengthening for induction
  meta_t                    job_meta;
  meta_t                    farrow_meta[FARROW_STAGES];
  symbol_t                  power_symbol[2];
  symbol_t                  fifo_entry[FIFO_DEPTH];
  logic [FIFO_COUNT_W-1:0]  pipeline_count;
  logic [  FIFO_PTR_W-1:0]  watch_place;

  assign job_meta = meta_t'(u_timing.job_meta_r);
  for (genvar stage = 0; stage < FARROW_STAGES; stage++) begin : g_farrow_meta
    assign farrow_meta[stage] = meta_t'(u_timing.u_farrow.meta_r[stage]);
  end
  assign power_symbol[0] = u_timing.u_power.symbol1_r;
  assign power_symbol[1] = u_timing.u_power.symbol2_r;
  assign watch_place = u_timing.u_fifo.rd_ptr_r + watch_ahead_r[FIFO_PTR_W-1:0];
  for (genvar place = 0; place < FIFO_DEPTH; place++) begin : g_fifo_entry
    assign fifo_entry[place] = symbol_t'(u_timing.u_fifo.mem[place]);
  end

  always_comb begin
    pipeline_count = FIFO_COUNT_W'(u_timing.job_active_r);
    for (int stage = 0; stage < FARROW_STAGES; stage++) begin
      pipeline_count = pipeline_count + FIFO_COUNT_W'(u_timing.u_farrow.valid_r[stage]);
    end
    pipeline_count = pipeline_count + FIFO_COUNT_W'(u_timing.u_power.valid_r[0])
                     + FIFO_COUNT_W'(u_timing.u_power.valid_r[1]);
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      // Per channel: the unit's weight registers against the reference
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        assert (u_timing.start_weights_r[channel] == event_weights_r[channel]);
        if (u_timing.estimate_wait_r[channel]) begin
          assert (u_timing.window_weights_r[channel] == event_weights_r[channel]);
        end
        assert (u_timing.weights_r[channel] == stream_weights_r[channel]);
        assert (u_timing.first_r[channel] == stream_first_r[channel]);
      end

      // Symbols in flight and the FIFO: no symbol is dropped. A read is
      // captured only for a symbol in the read engine, the read before the
      // engine's count.
      assert (u_timing.job_reads_r <= 3'd4);
      if (u_timing.capture_r) begin
        assert (u_timing.job_active_r);
        assert (u_timing.job_reads_r == {1'b0, u_timing.capture_tap_r} + 3'd1);
      end
      assert (u_timing.in_flight_r == pipeline_count);
      assert ({1'b0, u_timing.in_flight_r} + {1'b0, u_timing.u_fifo.count_r}
              <= (FIFO_COUNT_W + 1)'(FIFO_DEPTH));
      assert (FIFO_PTR_W'(u_timing.u_fifo.wr_ptr_r - u_timing.u_fifo.rd_ptr_r)
              == FIFO_PTR_W'(u_timing.u_fifo.count_r));

      // Where the watched symbol is
      case (watch_state_r)
        WATCH_NONE: ;
        WATCH_JOB: begin
          assert (u_timing.job_active_r);
          assert (job_meta.channel == watch_channel_r && job_meta.burst_start == watch_first_r
                  && job_meta.weights == watch_weights_r);
        end
        WATCH_POWER, WATCH_POWER + 4'd1: begin
          assert (u_timing.u_power.valid_r[watch_state_r[0]]);
          assert (power_symbol[watch_state_r[0]].channel == watch_channel_r
                  && power_symbol[watch_state_r[0]].burst_start == watch_first_r
                  && power_symbol[watch_state_r[0]].weights == watch_weights_r);
        end
        WATCH_FIFO: begin
          assert (watch_ahead_r < u_timing.u_fifo.count_r);
          for (int place = 0; place < FIFO_DEPTH; place++) begin
            if (watch_place == FIFO_PTR_W'(place)) begin
              assert (fifo_entry[place].channel == watch_channel_r
                      && fifo_entry[place].burst_start == watch_first_r
                      && fifo_entry[place].weights == watch_weights_r);
            end
          end
        end
        default: begin
          assert (watch_state_r < WATCH_POWER);
          for (int stage = 0; stage < FARROW_STAGES; stage++) begin
            if (watch_state_r == WATCH_FARROW + 4'(stage)) begin
              assert (u_timing.u_farrow.valid_r[stage]);
              assert (farrow_meta[stage].channel == watch_channel_r
                      && farrow_meta[stage].burst_start == watch_first_r
                      && farrow_meta[stage].weights == watch_weights_r);
            end
          end
        end
      endcase
    end
  end
`endif
`else
  weights_issued_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> issued_as_stream)
  else $error("symbol of channel %0d started with weights or a burst start flag not of its stream",
              start_channel);

  watched_symbol_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_at_head |-> carries_stream)
  else $error("watched symbol of channel %0d left out of order or with other weights",
              watch_channel_r);

`endif

endmodule
