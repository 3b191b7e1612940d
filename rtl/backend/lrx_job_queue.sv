// Decoder job queue: final codewords pass mid-frame ones, but never a mid-frame
// job of their own channel. Both kinds share one capacity of JOB_QUEUE_DEPTH.
// The job offered to the decoder is held until it is taken, so the choice
// cannot change under a stalled handshake.

module lrx_job_queue
  import lrx_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_push,
    input  rs_job_t i_job,
    output logic    o_full,
    output logic    o_valid,
    output rs_job_t o_job,
    input  logic    i_ready
);

  localparam int JOB_W = $bits(rs_job_t);
  localparam int COUNT_W = $clog2(JOB_QUEUE_DEPTH + 1);
  localparam int PER_CHANNEL_W = 2;

  logic                                          mid_push;
  logic                                          final_push;
  logic                                          mid_pop;
  logic                                          final_pop;
  logic                                          mid_empty;
  logic                                          final_empty;
  logic                                          mid_full;
  logic                                          final_full;
  logic    [     COUNT_W-1:0]                    mid_count;
  logic    [     COUNT_W-1:0]                    final_count;
  rs_job_t                                       mid_head;
  rs_job_t                                       final_head;
  logic    [NUM_CHANNELS-1:0][PER_CHANNEL_W-1:0] mid_queued_r;
  logic    [NUM_CHANNELS-1:0][PER_CHANNEL_W-1:0] mid_queued_nxt;
  logic                                          final_eligible;
  logic                                          pick_final;
  logic                                          held_r;
  logic                                          held_final_r;

  assign mid_push = i_push && !o_full && !i_job.final_codeword;
  assign final_push = i_push && !o_full && i_job.final_codeword;
  assign o_full = (COUNT_W + 1)'(mid_count) + (COUNT_W + 1)'(final_count)
      >= (COUNT_W + 1)'(JOB_QUEUE_DEPTH);

  lrx_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_QUEUE_DEPTH)
  ) u_mid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (mid_push),
      .i_data (i_job),
      .o_full (mid_full),
      .i_pop  (mid_pop),
      .o_data (mid_head),
      .o_empty(mid_empty),
      .o_count(mid_count)
  );

  lrx_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_QUEUE_DEPTH)
  ) u_final (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (final_push),
      .i_data (i_job),
      .o_full (final_full),
      .i_pop  (final_pop),
      .o_data (final_head),
      .o_empty(final_empty),
      .o_count(final_count)
  );

  // Priority with per-channel order
  assign final_eligible = !final_empty && (mid_queued_r[final_head.channel] == '0);
  assign pick_final = held_r ? held_final_r : final_eligible;
  assign o_valid = held_r || final_eligible || !mid_empty;
  assign o_job = pick_final ? final_head : mid_head;
  assign final_pop = o_valid && i_ready && pick_final;
  assign mid_pop = o_valid && i_ready && !pick_final;

  // Mid-frame jobs queued per channel
  always_comb begin
    mid_queued_nxt = mid_queued_r;
    if (mid_pop) begin
      mid_queued_nxt[mid_head.channel] = mid_queued_nxt[mid_head.channel] - 1'b1;
    end
    if (mid_push) begin
      mid_queued_nxt[i_job.channel] = mid_queued_nxt[i_job.channel] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_queued_r <= '0;
      held_r <= 1'b0;
      held_final_r <= 1'b0;
    end else begin
      mid_queued_r <= mid_queued_nxt;
      held_r <= o_valid && !i_ready;
      held_final_r <= pick_final;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_kind_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(mid_push && mid_full) && !(final_push && final_full));

  a_stable_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_job
  ));

  a_final_after_own_mid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      final_pop |-> mid_queued_r[final_head.channel] == '0);

  a_two_jobs_per_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mid_push |-> mid_queued_r[i_job.channel] < PER_CHANNEL_W'(2));
`endif

endmodule
