// Order, ownership and priority of lrx_job_queue, checked on two watched jobs
module lrx_job_queue_formal
  import lrx_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_push,
    input rs_job_t       i_job,
    input logic    [1:0] i_pick,
    input logic          i_ready
);

  // Any two jobs can be watched. The queue looks only at the channel and the
  // final flag, so we mark a watched job in two syndrome bits that no other
  // job carries and follow it by that mark.
  localparam int DEPTH = JOB_QUEUE_DEPTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int WATCHERS = 2;
  localparam int PER_CHANNEL_JOBS = 2;
  localparam logic [1:0] NO_MARK = 2'd0;

  function automatic logic [1:0] mark_of(input rs_job_t job);
    return job.syndrome[0][1:0];
  endfunction

  logic    full;
  logic    valid;
  rs_job_t head;
  rs_job_t job_in;
  logic    push_legal;
  logic    pop;
  logic    popped_final;
  chan_t   popped_channel;

  lrx_job_queue u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push_legal),
      .i_job  (job_in),
      .o_full (full),
      .o_valid(valid),
      .o_job  (head),
      .i_ready(i_ready)
  );

  assign pop = valid && i_ready;
  assign popped_final = head.final_codeword;
  assign popped_channel = head.channel;

  // Jobs queued per channel, as the payload unit sees them
  logic [COUNT_W-1:0] ref_count_r;
  logic [COUNT_W-1:0] ref_final_r;
  logic [COUNT_W-1:0] ref_mid_r;
  logic [NUM_CHANNELS-1:0][1:0] mids_of_r;
  logic [NUM_CHANNELS-1:0] final_of_r;
  logic [1:0] jobs_of_input;

  // A channel has two codeword halves, so at most two jobs of it are queued,
  // and its next frame starts only after the final codeword has been drained
  assign jobs_of_input = mids_of_r[i_job.channel] + 2'(final_of_r[i_job.channel]);
  assign push_legal = i_push && !full && jobs_of_input < 2'(PER_CHANNEL_JOBS)
      && !final_of_r[i_job.channel];

  // Watch choice and mark
  logic [WATCHERS-1:0] pick;
  logic [WATCHERS-1:0] watch_queued_r;

  assign pick[0] = push_legal && i_pick[0] && !watch_queued_r[0];
  assign pick[1] = push_legal && i_pick[1] && !watch_queued_r[1] && !pick[0];

  always_comb begin
    job_in = i_job;
    job_in.syndrome[0][1:0] = pick[0] ? 2'd1 : pick[1] ? 2'd2 : NO_MARK;
  end

  // Reference counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r <= '0;
      ref_final_r <= '0;
      ref_mid_r   <= '0;
      mids_of_r   <= '0;
      final_of_r  <= '0;
    end else begin
      ref_count_r <= ref_count_r + COUNT_W'(push_legal) - COUNT_W'(pop);
      ref_final_r <= ref_final_r + COUNT_W'(push_legal && job_in.final_codeword)
          - COUNT_W'(pop && popped_final);
      ref_mid_r <= ref_mid_r + COUNT_W'(push_legal && !job_in.final_codeword)
          - COUNT_W'(pop && !popped_final);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        mids_of_r[channel] <= mids_of_r[channel]
            + 2'(push_legal && !job_in.final_codeword && job_in.channel == chan_t'(channel))
            - 2'(pop && !popped_final && popped_channel == chan_t'(channel));
        if (push_legal && job_in.final_codeword && job_in.channel == chan_t'(channel)) begin
          final_of_r[channel] <= 1'b1;
        end else if (pop && popped_final && popped_channel == chan_t'(channel)) begin
          final_of_r[channel] <= 1'b0;
        end
      end
    end
  end

  // Watched jobs: content, and how many jobs of the same kind are ahead
  rs_job_t [WATCHERS-1:0] watch_job_r;
  logic [WATCHERS-1:0][COUNT_W-1:0] watch_ahead_r;
  logic first_older_r;
  logic [WATCHERS-1:0] watch_pop;
  logic [WATCHERS-1:0] same_kind_pop;

  for (genvar w = 0; w < WATCHERS; w++) begin : g_watch_next
    assign watch_pop[w] = pop && mark_of(head) == 2'(w + 1);
    assign same_kind_pop[w] = pop && popped_final == watch_job_r[w].final_codeword;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_queued_r <= '0;
      first_older_r  <= 1'b0;
    end else begin
      for (int w = 0; w < WATCHERS; w++) begin
        if (pick[w]) begin
          watch_queued_r[w] <= 1'b1;
          watch_job_r[w] <= job_in;
          watch_ahead_r[w] <= (job_in.final_codeword ? ref_final_r : ref_mid_r)
              - COUNT_W'(pop && popped_final == job_in.final_codeword);
        end else begin
          if (watch_pop[w]) begin
            watch_queued_r[w] <= 1'b0;
          end
          if (same_kind_pop[w] && watch_ahead_r[w] != '0) begin
            watch_ahead_r[w] <= watch_ahead_r[w] - 1'b1;
          end
        end
      end
      // The first watched job is older when the second is picked after it
      if (pick[1]) begin
        first_older_r <= watch_queued_r[0] && !watch_pop[0];
      end else if (pick[0]) begin
        first_older_r <= !(watch_queued_r[1] && !watch_pop[1]);
      end
    end
  end

  // Offer held under a stall
  logic    offer_held_r;
  rs_job_t offer_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_held_r <= 1'b0;
    end else begin
      offer_held_r <= valid && !i_ready;
    end
    offer_job_r <= head;
  end

  // Property terms
  logic [WATCHERS-1:0] watch_final;
  logic [WATCHERS-1:0] watch_at_head;
  logic [WATCHERS-1:0] watch_eligible;
  logic [WATCHERS-1:0] watch_older;
  logic [WATCHERS-1:0] same_channel_older_queued;
  logic [WATCHERS-1:0] watch_offered;
  logic [WATCHERS-1:0] mid_head_due;

  for (genvar w = 0; w < WATCHERS; w++) begin : g_terms
    localparam int OTHER = 1 - w;
    assign watch_final[w] = watch_job_r[w].final_codeword;
    assign watch_at_head[w] = watch_queued_r[w] && watch_ahead_r[w] == '0;
    assign watch_eligible[w] = mids_of_r[watch_job_r[w].channel] == '0;
    assign watch_older[w] = (w == 0) ? first_older_r : !first_older_r;
    assign same_channel_older_queued[w] = watch_queued_r[OTHER] && watch_older[OTHER]
        && watch_job_r[OTHER].channel == watch_job_r[w].channel;
    assign watch_offered[w] = valid && mark_of(head) == 2'(w + 1);
    // The final head, seen through the other watcher, is blocked by its channel
    assign mid_head_due[w] = ref_final_r == '0 || (watch_at_head[OTHER] && watch_final[OTHER]
        && !watch_eligible[OTHER]);
  end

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

  // Capacity, offer and hold
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      assert (full == (ref_count_r == COUNT_W'(DEPTH)));
      assert (valid == (ref_count_r != '0));
      if (valid) assert (mark_of(head) != 2'd3);
      if (offer_held_r) assert (valid && head == offer_job_r);
    end
  end

  for (genvar w = 0; w < WATCHERS; w++) begin : g_watch_props
    always_comb begin
      if (past_valid_r && i_rst_n) begin
        // Leaves once, intact, as the head of its own kind
        if (watch_pop[w]) begin
          assert (watch_queued_r[w] && head == watch_job_r[w] && watch_ahead_r[w] == '0);
        end
        if (valid && watch_at_head[w] && popped_final == watch_final[w]) begin
          assert (watch_offered[w]);
        end
        // Never ahead of an older job of its channel
        if (watch_pop[w]) assert (!same_channel_older_queued[w]);
        // A fresh offer takes an eligible final head, or else the mid head
        if (!offer_held_r && watch_at_head[w] && watch_final[w] && watch_eligible[w]) begin
          assert (watch_offered[w]);
        end
        if (!offer_held_r && watch_at_head[w] && !watch_final[w] && mid_head_due[w]) begin
          assert (watch_offered[w]);
        end
      end
    end
  end

  // Reachability of the interesting cases
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      cover (full);
      cover (offer_held_r && pop);
      for (int w = 0; w < WATCHERS; w++) begin
        // A final passes an older mid-frame job of another channel
        cover (watch_pop[w] && watch_final[w] && watch_queued_r[1-w] && !watch_final[1-w]
               && watch_older[1-w] && watch_job_r[1-w].channel != watch_job_r[w].channel);
        // A final waits behind a mid-frame job of its own channel
        cover (watch_pop[w] && !watch_final[w] && watch_queued_r[1-w] && watch_final[1-w]
               && watch_job_r[1-w].channel == watch_job_r[w].channel);
      end
    end
  end

  // Strengthening for induction: the counts and the watched jobs match the
  // queue's registers entry by entry
  localparam int PTR_W = $clog2(DEPTH);

  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] live_mids_of;
  logic [NUM_CHANNELS-1:0][COUNT_W-1:0] live_finals_of;
  logic [DEPTH-1:0] mid_live;
  logic [DEPTH-1:0] final_live;
  rs_job_t [DEPTH-1:0] mid_entry;
  rs_job_t [DEPTH-1:0] final_entry;

  // Entries by their place in the register array, so no entry is muxed
  for (genvar k = 0; k < DEPTH; k++) begin : g_entry
    logic [PTR_W-1:0] mid_distance;
    logic [PTR_W-1:0] final_distance;
    assign mid_distance = PTR_W'(k) - u_queue.u_mid.rd_ptr_r;
    assign final_distance = PTR_W'(k) - u_queue.u_final.rd_ptr_r;
    assign mid_live[k] = COUNT_W'(mid_distance) < ref_mid_r;
    assign final_live[k] = COUNT_W'(final_distance) < ref_final_r;
    assign mid_entry[k] = u_queue.u_mid.mem[k];
    assign final_entry[k] = u_queue.u_final.mem[k];

    always_comb begin
      if (past_valid_r && i_rst_n) begin
        if (mid_live[k]) begin
          assert (!mid_entry[k].final_codeword);
          assert (mark_of(mid_entry[k]) != 2'd3);
        end
        if (final_live[k]) begin
          assert (final_entry[k].final_codeword);
          assert (mark_of(final_entry[k]) != 2'd3);
        end
        for (int w = 0; w < WATCHERS; w++) begin
          if (mid_live[k] && mark_of(mid_entry[k]) == 2'(w + 1)) begin
            assert (watch_queued_r[w] && !watch_final[w]
                    && watch_ahead_r[w] == COUNT_W'(mid_distance));
          end
          if (final_live[k] && mark_of(final_entry[k]) == 2'(w + 1)) begin
            assert (watch_queued_r[w] && watch_final[w]
                    && watch_ahead_r[w] == COUNT_W'(final_distance));
          end
        end
      end
    end
  end

  always_comb begin
    live_mids_of   = '0;
    live_finals_of = '0;
    for (int k = 0; k < DEPTH; k++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        live_mids_of[channel] = live_mids_of[channel]
            + COUNT_W'(mid_live[k] && mid_entry[k].channel == chan_t'(channel));
        live_finals_of[channel] = live_finals_of[channel]
            + COUNT_W'(final_live[k] && final_entry[k].channel == chan_t'(channel));
      end
    end
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      assert (u_queue.u_mid.count_r == ref_mid_r);
      assert (u_queue.u_final.count_r == ref_final_r);
      assert (ref_count_r == ref_mid_r + ref_final_r);
      assert (ref_mid_r <= COUNT_W'(DEPTH) && ref_final_r <= COUNT_W'(DEPTH));
      assert (ref_count_r <= COUNT_W'(DEPTH));
      assert (PTR_W'(u_queue.u_mid.wr_ptr_r - u_queue.u_mid.rd_ptr_r) == PTR_W'(ref_mid_r));
      assert (PTR_W'(u_queue.u_final.wr_ptr_r - u_queue.u_final.rd_ptr_r) == PTR_W'(ref_final_r));
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        assert (u_queue.mid_queued_r[channel] == mids_of_r[channel]);
        assert (live_mids_of[channel] == COUNT_W'(mids_of_r[channel]));
        assert (live_finals_of[channel] == COUNT_W'(final_of_r[channel]));
        assert (COUNT_W'(mids_of_r[channel]) + COUNT_W'(final_of_r[channel])
                <= COUNT_W'(PER_CHANNEL_JOBS));
      end
      assert (offer_held_r == u_queue.held_r);
      if (u_queue.held_r) begin
        assert (offer_job_r == (u_queue.held_final_r ? u_queue.final_head : u_queue.mid_head));
        if (u_queue.held_final_r) begin
          assert (ref_final_r != '0 && mids_of_r[u_queue.final_head.channel] == '0);
        end else begin
          assert (ref_mid_r != '0);
        end
      end
      for (int w = 0; w < WATCHERS; w++) begin
        if (watch_queued_r[w]) begin
          assert (mark_of(watch_job_r[w]) == 2'(w + 1));
          if (watch_final[w]) begin
            assert (watch_ahead_r[w] < ref_final_r);
            assert (u_queue.u_final.mem[u_queue.u_final.rd_ptr_r + watch_ahead_r[w][PTR_W-1:0]]
                    == watch_job_r[w]);
          end else begin
            assert (watch_ahead_r[w] < ref_mid_r);
            assert (u_queue.u_mid.mem[u_queue.u_mid.rd_ptr_r + watch_ahead_r[w][PTR_W-1:0]]
                    == watch_job_r[w]);
          end
        end
      end
      // Two watched jobs: order within a kind follows the queue, and a channel's
      // final is never older than its queued mid-frame job
      if (watch_queued_r == '1) begin
        if (watch_final[0] == watch_final[1]) begin
          assert (first_older_r == (watch_ahead_r[0] < watch_ahead_r[1]));
        end else if (watch_job_r[0].channel == watch_job_r[1].channel) begin
          assert (first_older_r == !watch_final[0]);
        end
      end
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full == (ref_count_r == COUNT_W'(DEPTH)))
  else $error("job queue full flag differs from the reference count");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (ref_count_r != '0))
  else $error("job queue offers nothing while holding jobs, or offers from nothing");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> mark_of(head) != 2'd3)
  else $error("job queue offers a job with two watch marks");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer_held_r |-> valid && head == offer_job_r)
  else $error("job queue changed its offer under a stall");

  for (genvar w = 0; w < WATCHERS; w++) begin : g_watch_props
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_pop[w] |-> watch_queued_r[w] && head == watch_job_r[w] && watch_ahead_r[w] == '0)
    else $error("watched job %0d left twice, changed, or left ahead of its kind", w);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid && watch_at_head[w] && popped_final == watch_final[w] |-> watch_offered[w])
    else $error("watched job %0d heads its kind but another job of that kind is offered", w);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      watch_pop[w] |-> !same_channel_older_queued[w])
    else $error("watched job %0d left ahead of an older job of its channel", w);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !offer_held_r && watch_at_head[w] && watch_final[w] && watch_eligible[w] |-> watch_offered[w])
    else $error("eligible final head %0d not offered", w);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !offer_held_r && watch_at_head[w] && !watch_final[w] && mid_head_due[w] |-> watch_offered[w])
    else $error("mid-frame head %0d not offered while no final is eligible", w);
  end
`endif

endmodule
