// The frame sync holds its decision input for at most 18 cycles in which its
// token output does not wait, and for at most 54 cycles when the output is
// taken at least every third cycle (PACED) (Design specification, Frame sync,
// Timing). The simulator checks the same properties in the unit itself
// (hold_steps_a, hold_bound_a, abort_or_open_a and hold_backlog_a).
module lrx_frame_sync_hold_formal
  import lrx_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input chan_mask_t                    i_enable,
    input logic       [  SYNC_MAG_W-1:0] i_sync_threshold,
    input logic       [SEARCH_LEN_W-1:0] i_search_length,
    input logic                          i_valid,
    input decision_t                     i_decision,
    input logic                          i_mf_valid,
    input period_t                       i_mf_period,
    input logic       [      TIME_W-1:0] i_station_time,
    input chan_mask_t                    i_victim,
    input logic                          i_reference,
    input logic                          i_ready
);

  // The queue loses OUTPUT_DEPTH - 2 tokens and one for each channel's abort
  localparam int OUTPUT_DEPTH = 4;
  localparam int HOLD_STEPS = OUTPUT_DEPTH - 2 + NUM_CHANNELS;
  localparam int STEPS_W = 5;
  localparam int COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int PAYLOAD_PACE = 3;
  localparam int HOLD_BOUND = PAYLOAD_PACE * HOLD_STEPS;

  logic                       ready;
  logic                       valid;
  frame_token_t               token;
  chan_mask_t                 frame_open;
  chan_mask_t                 frame_active;
  chan_t                      reference_channel;
  period_t                    reference_period;
  chan_event_t                release_event;
  chan_event_t                lock_event;
  chan_event_t                crc_event;
  chan_event_t                overflow_event;
  chan_event_t                abort_event;
  logic                       output_waits;
  logic                       step;
  logic         [STEPS_W-1:0] steps_r;
  logic         [        5:0] waits_r;
  logic         [        1:0] run_r;
  logic         [        1:0] hold_run_r;
  chan_mask_t                 open_channels;
  chan_mask_t                 pending;
  logic         [COUNT_W-1:0] queued;
  int                         backlog;
  logic                       past_valid_r;

  lrx_frame_sync u_fs (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (i_enable),
      .i_sync_threshold    (i_sync_threshold),
      .i_search_length     (i_search_length),
      .i_valid             (i_valid),
      .i_decision          (i_decision),
      .o_ready             (ready),
      .i_mf_valid          (i_mf_valid),
      .i_mf_period         (i_mf_period),
      .i_station_time      (i_station_time),
      .i_victim            (i_victim),
      .o_reference_channel (reference_channel),
      .o_reference_period  (reference_period),
      .i_reference         (i_reference),
      .o_valid             (valid),
      .o_token             (token),
      .i_ready             (i_ready),
      .o_frame_open        (frame_open),
      .o_frame_active      (frame_active),
      .o_release           (release_event),
      .o_sync_lock         (lock_event),
      .o_crc_failure       (crc_event),
      .o_candidate_overflow(overflow_event),
      .o_aborted_frame     (abort_event)
  );

  // Cycles of the current hold, before this one, in which the output did not wait
  assign output_waits = valid && !i_ready;
  assign step = !ready && !output_waits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ready) begin
      steps_r <= '0;
    end else if (step && steps_r != '1) begin
      steps_r <= steps_r + 1'b1;
    end
  end

  // Waits of the current hold, all of them and the ones in a row up to now,
  // and the waits in a row whether held or not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ready) begin
      waits_r    <= '0;
      hold_run_r <= '0;
    end else if (output_waits) begin
      if (waits_r != '1) waits_r <= waits_r + 1'b1;
      if (hold_run_r != '1) hold_run_r <= hold_run_r + 1'b1;
    end else begin
      hold_run_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !output_waits) begin
      run_r <= '0;
    end else if (run_r != '1) begin
      run_r <= run_r + 1'b1;
    end
  end

  // Tokens still to leave: the queue, the pending aborts and one abort for
  // each open frame, plus the slots below two that an abort push can fill
  // without a token leaving
  assign open_channels = frame_open;
  assign pending = u_fs.abort_pending_r;
  assign queued = u_fs.output_count_r;
  assign backlog = int'(steps_r) + int'(queued) + $countones(
      pending
  ) + $countones(
      open_channels
  ) + (queued < COUNT_W'(2) ? 2 - int'(queued) : 0);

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
      if (!ready) assert (int'(steps_r) + int'(step) <= HOLD_STEPS);
      // Strengthening for induction: a channel has an abort pending or a
      // frame open, never both, and a hold never gains backlog
      assert ((pending & open_channels) == '0);
      assert (queued <= COUNT_W'(OUTPUT_DEPTH));
      if (!ready) assert (backlog <= HOLD_STEPS + 2);
    end
  end

`ifdef PACED
  // The payload unit takes a token at least every third cycle
  always_comb begin
    if (past_valid_r && i_rst_n) assume (!(output_waits && run_r >= 2'(PAYLOAD_PACE - 1)));
  end

  always_comb begin
    if (past_valid_r && i_rst_n && !ready) begin
      assert (int'(steps_r) + int'(waits_r) + 1 <= HOLD_BOUND);
      // Strengthening: every run of waits in a hold ends in a cycle without one
      assert (int'(waits_r) <= 2 * int'(steps_r) + int'(hold_run_r));
      assert (hold_run_r <= run_r);
    end
  end
`endif
`endif

endmodule
