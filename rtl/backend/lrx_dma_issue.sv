// DMA address issue. Buffered bursts wait in a mid-frame queue and a final
// queue, and ready headers are picked round-robin over the channels. One
// address is issued per cycle with headers first, then final bursts, then
// mid-frame bursts, and a mid-frame burst needs a free outstanding slot beyond
// the one kept for final bursts and headers.

module lrx_dma_issue
  import lrx_pkg::*;
  import lrx_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Buffered bursts
    input  logic   i_push_mid,
    input  logic   i_push_final,
    input  burst_t i_burst,
    output logic   o_mid_full,
    output logic   o_final_full,

    // Record banks
    input  chan_mask_t                                    i_header_ready,
    input  chan_mask_t                                    i_head_bank,
    input  slot_addr_t  [NUM_CHANNELS-1:0][NUM_BANKS-1:0] i_slot_addr,
    input  ring_index_t [NUM_CHANNELS-1:0][NUM_BANKS-1:0] i_slot_index,
    output logic                                          o_header_issue,
    output chan_t                                         o_header_channel,

    // Write responses
    input logic i_response,

    // AXI4 write address
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic [           3:0] o_awqos,
    output logic                  o_awvalid,
    input  logic                  i_awready,

    // Burst accepted by the address channel
    output logic       o_job_valid,
    output write_job_t o_job,

    output logic o_idle
);

  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [OUTSTANDING_W-1:0] MAX_OUTSTANDING = OUTSTANDING_W'(AXI_MAX_OUTSTANDING);
  localparam logic [OUTSTANDING_W-1:0] MID_OUTSTANDING = OUTSTANDING_W'(AXI_MAX_OUTSTANDING - 1);
  localparam logic [RECORD_SEQ_W-1:0] FIRST_SEQUENCE = RECORD_SEQ_W'(1);

  // Queues
  burst_t                                   mid_head;
  burst_t                                   final_head;
  logic                                     mid_empty;
  logic                                     final_empty;
  logic                                     mid_pop;
  logic                                     final_pop;
  logic   [  $clog2(MID_QUEUE_DEPTH+1)-1:0] mid_count;
  logic   [$clog2(FINAL_QUEUE_DEPTH+1)-1:0] final_count;

  lrx_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MID_QUEUE_DEPTH)
  ) u_mid_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push_mid),
      .i_data (i_burst),
      .o_full (o_mid_full),
      .i_pop  (mid_pop),
      .o_data (mid_head),
      .o_empty(mid_empty),
      .o_count(mid_count)
  );

  lrx_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(FINAL_QUEUE_DEPTH)
  ) u_final_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push_final),
      .i_data (i_burst),
      .o_full (o_final_full),
      .i_pop  (final_pop),
      .o_data (final_head),
      .o_empty(final_empty),
      .o_count(final_count)
  );

  // Queued bursts per record, for the per-channel order
  logic       [ NUM_CHANNELS-1:0][   NUM_BANKS-1:0][MID_QUEUED_W-1:0] mid_queued_r;
  logic       [ NUM_CHANNELS-1:0][   NUM_BANKS-1:0][MID_QUEUED_W-1:0] mid_queued_nxt;
  logic       [ NUM_CHANNELS-1:0][   NUM_BANKS-1:0]                   final_queued_r;
  logic       [ NUM_CHANNELS-1:0][   NUM_BANKS-1:0]                   final_queued_nxt;

  // Issue state
  logic       [OUTSTANDING_W-1:0]                                     outstanding_r;
  logic       [OUTSTANDING_W-1:0]                                     outstanding_nxt;
  logic       [ NUM_CHANNELS-1:0][RECORD_SEQ_W-1:0]                   sequence_r;
  chan_t                                                              round_robin_r;
  logic                                                               last_header_valid_r;
  chan_t                                                              last_header_channel_r;
  logic                                                               awvalid_r;
  logic       [   AXI_ADDR_W-1:0]                                     awaddr_r;
  logic       [              7:0]                                     awlen_r;
  write_job_t                                                         job_r;

  // Header choice
  chan_mask_t                                                         header_candidates;
  logic                                                               header_found;
  chan_t                                                              header_channel;
  chan_t                                                              candidate;

  always_comb begin
    header_candidates = i_header_ready;
    if (last_header_valid_r) begin
      header_candidates[last_header_channel_r] = 1'b0;
    end

    header_found   = 1'b0;
    header_channel = '0;
    for (int step = 0; step < NUM_CHANNELS; step++) begin
      candidate = round_robin_r + chan_t'(step);
      if (!header_found && header_candidates[candidate]) begin
        header_found   = 1'b1;
        header_channel = candidate;
      end
    end
  end

  // Eligibility and priority
  logic address_free;
  logic header_ok;
  logic final_ok;
  logic mid_ok;
  logic issue_header;
  logic issue_final;
  logic issue_mid;
  logic issue_any;
  logic header_bank;

  assign address_free = !awvalid_r || i_awready;
  assign header_bank = i_head_bank[header_channel];
  assign header_ok = header_found && outstanding_r < MAX_OUTSTANDING;
  // A record closed early has no final burst, so its mid-frame bursts must
  // also go before the next record's final burst
  assign final_ok = !final_empty && outstanding_r < MAX_OUTSTANDING
      && mid_queued_r[final_head.channel][final_head.bank] == '0
      && !(final_head.bank != i_head_bank[final_head.channel]
           && mid_queued_r[final_head.channel][!final_head.bank] != '0);
  // The other bank holds the previous record only when this one is not the oldest
  assign mid_ok = !mid_empty && outstanding_r < MID_OUTSTANDING
      && !(mid_head.bank != i_head_bank[mid_head.channel]
           && final_queued_r[mid_head.channel][!mid_head.bank]);

  assign issue_header = address_free && header_ok;
  assign issue_final = address_free && !header_ok && final_ok;
  assign issue_mid = address_free && !header_ok && !final_ok && mid_ok;
  assign issue_any = issue_header || issue_final || issue_mid;
  assign mid_pop = issue_mid;
  assign final_pop = issue_final;

  assign o_header_issue = issue_header;
  assign o_header_channel = header_channel;

  // Next address and job
  burst_t                      burst_chosen;
  logic       [AXI_ADDR_W-1:0] address_nxt;
  write_job_t                  job_nxt;

  always_comb begin
    burst_chosen = issue_final ? final_head : mid_head;
    job_nxt = '0;
    if (issue_header) begin
      job_nxt.header = 1'b1;
      job_nxt.channel = header_channel;
      job_nxt.bank = header_bank;
      job_nxt.beats = beat_count_t'(HEADER_BEATS);
      job_nxt.index = i_slot_index[header_channel][header_bank];
      job_nxt.record_sequence = sequence_r[header_channel];
      address_nxt = {i_slot_addr[header_channel][header_bank], SLOT_OFFSET_W'(0)};
    end else begin
      job_nxt.channel = burst_chosen.channel;
      job_nxt.bank = burst_chosen.bank;
      job_nxt.first_entry = burst_chosen.first_entry;
      job_nxt.beats = burst_chosen.beats;
      job_nxt.index = i_slot_index[burst_chosen.channel][burst_chosen.bank];
      address_nxt = {
        i_slot_addr[burst_chosen.channel][burst_chosen.bank],
        burst_chosen.beat_offset,
        BEAT_BYTES_LOG2'(0)
      };
    end
  end

  // Queued counts
  always_comb begin
    mid_queued_nxt   = mid_queued_r;
    final_queued_nxt = final_queued_r;
    if (i_push_mid) begin
      mid_queued_nxt[i_burst.channel][i_burst.bank] =
          mid_queued_nxt[i_burst.channel][i_burst.bank] + 1'b1;
    end
    if (issue_mid) begin
      mid_queued_nxt[mid_head.channel][mid_head.bank] =
          mid_queued_nxt[mid_head.channel][mid_head.bank] - 1'b1;
    end
    if (issue_final) begin
      final_queued_nxt[final_head.channel][final_head.bank] = 1'b0;
    end
    if (i_push_final) begin
      final_queued_nxt[i_burst.channel][i_burst.bank] = 1'b1;
    end
  end

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (issue_any && !i_response) begin
      outstanding_nxt = outstanding_r + 1'b1;
    end else if (!issue_any && i_response) begin
      outstanding_nxt = outstanding_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_queued_r          <= '0;
      final_queued_r        <= '0;
      outstanding_r         <= '0;
      round_robin_r         <= '0;
      last_header_valid_r   <= 1'b0;
      last_header_channel_r <= '0;
      awvalid_r             <= 1'b0;
      awaddr_r              <= '0;
      awlen_r               <= '0;
      job_r                 <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        sequence_r[channel] <= FIRST_SEQUENCE;
      end
    end else begin
      mid_queued_r        <= mid_queued_nxt;
      final_queued_r      <= final_queued_nxt;
      outstanding_r       <= outstanding_nxt;
      last_header_valid_r <= issue_header;

      if (issue_header) begin
        last_header_channel_r <= header_channel;
        round_robin_r <= header_channel + 1'b1;
        // Sequence numbers skip zero on wrap
        sequence_r[header_channel] <= (sequence_r[header_channel] == '1) ?
            FIRST_SEQUENCE : sequence_r[header_channel] + 1'b1;
      end

      if (issue_any) begin
        awvalid_r <= 1'b1;
        awaddr_r  <= address_nxt;
        awlen_r   <= 8'(job_nxt.beats - 1'b1);
        job_r     <= job_nxt;
      end else if (i_awready) begin
        awvalid_r <= 1'b0;
      end
    end
  end

  // AXI write address
  assign o_awid = '0;
  assign o_awaddr = awaddr_r;
  assign o_awlen = awlen_r;
  assign o_awsize = AXI_SIZE_16;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awlock = 1'b0;
  assign o_awcache = AXI_CACHE_MODIFIABLE;
  assign o_awprot = '0;
  assign o_awqos = '0;
  assign o_awvalid = awvalid_r;

  assign o_job_valid = awvalid_r && i_awready;
  assign o_job = job_r;

  assign o_idle = mid_empty && final_empty && outstanding_r == '0 && !awvalid_r;

  // Queue fill counts are not needed here
  logic unused_counts;
  assign unused_counts = ^{mid_count, final_count};

`ifndef SYNTHESIS
  aw_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ))
  else $error("lrx_dma_issue: AW payload changed while stalled");

  outstanding_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= MAX_OUTSTANDING)
  else $error("lrx_dma_issue: more than %0d bursts outstanding", AXI_MAX_OUTSTANDING);

  response_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_response |-> outstanding_r != '0)
  else $error("lrx_dma_issue: response without an outstanding burst");

  mid_reserve_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_mid |-> outstanding_r < MID_OUTSTANDING)
  else $error("lrx_dma_issue: mid-frame burst took the reserved slot");

  burst_size_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push_mid || i_push_final |->
                   i_burst.beats != '0 && i_burst.beats <= beat_count_t'(AXI_MAX_BEATS)
                   && 32'(i_burst.beat_offset) + 32'(i_burst.beats) <= SLOT_BEATS)
  else
    $error(
        "lrx_dma_issue: burst of %0d beats at beat %0d leaves the slot",
        i_burst.beats,
        i_burst.beat_offset
    );

  single_push_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push_mid && i_push_final))
  else $error("lrx_dma_issue: two bursts pushed in one cycle");

  final_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push_final |-> !final_queued_r[i_burst.channel][i_burst.bank])
  else $error("lrx_dma_issue: second final burst for one record");

  mid_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push_mid |-> mid_queued_r[i_burst.channel][i_burst.bank] < MID_QUEUED_W'(MID_QUEUE_DEPTH))
  else $error("lrx_dma_issue: mid-frame count overflow");
`endif

endmodule
