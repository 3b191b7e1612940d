// Ring ownership and AXI write rules of lrx_dma under a legal token source,
// host and AXI slave
module lrx_dma_formal
  import lrx_pkg::*;
#(
    parameter int HOST_SETTLE  = 3,
    parameter int CHANNEL_BITS = CHAN_W,
    parameter bit FIXED_RINGS  = 1'b0,
    parameter bit PROMPT_SLAVE = 1'b0,
    parameter int RECORD_BEATS = 0,
    parameter bit ALL_COVERS   = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host
    input logic                                i_enable,
    input logic                                i_ring_write,
    input chan_t                               i_ring_channel,
    input logic        [NUM_CHANNELS-1:0][8:0] i_ring_high,
    input logic        [NUM_CHANNELS-1:0][7:0] i_ring_low,
    input logic        [NUM_CHANNELS-1:0][3:0] i_ring_size,
    input logic                                i_free_write,
    input chan_t                               i_free_channel,
    input ring_index_t                         i_free_value,
    input logic        [             7:0]      i_irq_count,
    input logic        [            23:0]      i_irq_timeout,
    input logic                                i_header_error_clear,

    // Token source
    input logic          i_valid,
    input record_token_t i_token,

    // AXI slave
    input logic                i_awready,
    input logic                i_wready,
    input logic                i_bvalid,
    input logic [         1:0] i_bresp,
    input logic [AXI_ID_W-1:0] i_bid
);

  // Each channel's ring lies in its own 512 KB region: address bits 31:23 are
  // the channel's high part, bits 22:19 the channel and bits 18:11 the slot
  // position, and the ring starts at a multiple of its size in the region.
  // Any address then names exactly one channel and one ring position.
  localparam int HIGH_W = 9;
  localparam int POSITION_W = MAX_RING_LOG2;
  localparam int OUTSTANDING = AXI_MAX_OUTSTANDING;
  localparam int LIST_W = $clog2(OUTSTANDING + 2);
  localparam int BEAT_INDEX_W = SLOT_OFFSET_W - 4;
  localparam int LAST_BEAT_INDEX = (1 << BEAT_INDEX_W) - 1;

  typedef enum logic [1:0] {
    SOURCE_IDLE  = 2'd0,
    SOURCE_OPEN  = 2'd1,
    SOURCE_FINAL = 2'd2
  } source_state_e;

  function automatic logic [POSITION_W:0] ring_slots(input logic [3:0] size);
    return (size > 4'(MAX_RING_LOG2)) ? (POSITION_W + 1)'(1 << MAX_RING_LOG2)
        : (POSITION_W + 1)'(1) << size;
  endfunction

  // Tokens, ring writes and frees may be kept to the lowest 2**CHANNEL_BITS
  // channels to shorten a bounded proof
  localparam chan_t CHANNEL_MASK = chan_t'((1 << CHANNEL_BITS) - 1);
  chan_t ring_channel;
  chan_t free_channel;

  assign ring_channel = i_ring_channel & CHANNEL_MASK;
  assign free_channel = i_free_channel & CHANNEL_MASK;

  // Host configuration
  logic [NUM_CHANNELS-1:0][HIGH_W-1:0] high_r;
  logic [NUM_CHANNELS-1:0][POSITION_W-1:0] low_r;
  logic [NUM_CHANNELS-1:0][3:0] size_r;
  ring_index_t [NUM_CHANNELS-1:0] free_r;
  backend_cfg_t cfg;
  logic ring_write;
  logic free_write;
  logic dma_idle;
  ring_index_t [NUM_CHANNELS-1:0] alloc_index;
  ring_index_t [NUM_CHANNELS-1:0] done_index;

  // The register block takes a ring write when, in the cycle before, the DMA
  // enable was low and the DMA was idle. HOST_SETTLE counts the cycles the
  // enable has been low by then: 1 is all the register block checks. The
  // host hands back only slots the DMA has completed.
  logic [HOST_SETTLE-1:0] disabled_r;
  logic idle_r;

  assign ring_write = i_ring_write && disabled_r == '1 && idle_r;
  assign free_write = i_free_write && !(ring_write && ring_channel == free_channel)
      && ring_index_t'(i_free_value - free_r[free_channel])
         <= ring_index_t'(done_index[free_channel] - free_r[free_channel]);

  function automatic logic [POSITION_W-1:0] aligned_low(input logic [POSITION_W-1:0] low,
                                                        input logic [3:0] size);
    return low & ~POSITION_W'(ring_slots(size) - 1'b1);
  endfunction

  // Fixed rings, for a deeper bounded proof: channel n has 2**n slots at the
  // start of its region
  localparam logic [HIGH_W-1:0] FIXED_HIGH = 9'h15A;

  logic [NUM_CHANNELS-1:0][HIGH_W-1:0] ring_high;
  logic [NUM_CHANNELS-1:0][POSITION_W-1:0] ring_low;
  logic [NUM_CHANNELS-1:0][3:0] ring_size;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (FIXED_RINGS) begin
        ring_high[channel] = FIXED_HIGH;
        ring_low[channel]  = '0;
        ring_size[channel] = 4'(channel);
      end else begin
        ring_high[channel] = i_ring_high[channel];
        ring_low[channel]  = aligned_low(i_ring_low[channel], i_ring_size[channel]);
        ring_size[channel] = i_ring_size[channel];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r     <= ring_high;
      low_r      <= ring_low;
      size_r     <= ring_size;
      free_r     <= '0;
      disabled_r <= '0;
      idle_r     <= 1'b0;
    end else begin
      disabled_r <= HOST_SETTLE'({disabled_r, !i_enable});
      idle_r     <= dma_idle;
      if (ring_write) begin
        high_r[ring_channel] <= ring_high[ring_channel];
        low_r[ring_channel]  <= ring_low[ring_channel];
        size_r[ring_channel] <= ring_size[ring_channel];
        free_r[ring_channel] <= '0;
      end
      if (free_write) begin
        free_r[free_channel] <= i_free_value;
      end
    end
  end

  always_comb begin
    cfg = '0;
    cfg.dma_enable = i_enable;
    cfg.irq_count = i_irq_count;
    cfg.irq_timeout = i_irq_timeout;
    cfg.header_error_clear = i_header_error_clear;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ring_base[channel] = {high_r[channel], chan_t'(channel), low_r[channel], 11'b0};
      cfg.ring_log2_slots[channel] = size_r[channel];
      cfg.free_index[channel] = free_r[channel];
    end
    if (ring_write) begin
      cfg.ring_reset[ring_channel] = 1'b1;
    end
  end

  // Token source: OPEN on an idle channel, then bursts of consecutive beats
  // with no other channel's data inside, at most one final burst and then
  // CLOSE. RECORD_BEATS, when not zero, caps the data beats of a record to
  // shorten a bounded proof.
  localparam int RECORD_BEATS_W = 8;

  source_state_e [NUM_CHANNELS-1:0] source_r;
  logic [NUM_CHANNELS-1:0][3:0] bursts_r;
  logic [NUM_CHANNELS-1:0][RECORD_BEATS_W-1:0] beats_r;
  logic beats_left;
  logic record_last_beat;
  logic in_burst_r;
  chan_t burst_channel_r;
  logic [BEAT_INDEX_W-1:0] next_beat_r;
  logic [4:0] burst_beats_r;
  logic token_legal;
  logic token_valid;
  logic token_ready;
  logic token_accept;
  logic [BEAT_INDEX_W-1:0] token_beat;

  record_token_t token;

  always_comb begin
    token = i_token;
    token.channel = i_token.channel & CHANNEL_MASK;
  end

  assign token_beat = token.offset[SLOT_OFFSET_W-1:4];
  assign beats_left = RECORD_BEATS == 0 || beats_r[token.channel] < RECORD_BEATS_W'(RECORD_BEATS);
  assign record_last_beat = RECORD_BEATS != 0
      && beats_r[token.channel] == RECORD_BEATS_W'(RECORD_BEATS - 1);

  always_comb begin
    token_legal = 1'b0;
    unique case (token.kind)
      RECORD_OPEN: token_legal = source_r[token.channel] == SOURCE_IDLE;
      RECORD_DATA: begin
        token_legal = source_r[token.channel] == SOURCE_OPEN && token.offset[3:0] == '0
            && beats_left;
        if (in_burst_r) begin
          token_legal = token_legal && !token.burst_first && token.channel == burst_channel_r
              && token_beat == next_beat_r;
        end else begin
          token_legal = token_legal && token.burst_first
              && bursts_r[token.channel] < 4'(MAX_CODEWORDS);
        end
        // No burst past 17 beats or past the end of the slot
        if ((in_burst_r && burst_beats_r == 5'(AXI_MAX_BEATS - 1))
            || token_beat == BEAT_INDEX_W'(LAST_BEAT_INDEX) || record_last_beat) begin
          token_legal = token_legal && token.burst_last;
        end
      end
      RECORD_CLOSE: begin
        token_legal = source_r[token.channel] != SOURCE_IDLE
            && !(in_burst_r && burst_channel_r == token.channel);
      end
      default: token_legal = 1'b0;
    endcase
  end

  assign token_valid  = i_valid && token_legal;
  assign token_accept = token_valid && token_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_r   <= '{default: SOURCE_IDLE};
      bursts_r   <= '0;
      beats_r    <= '0;
      in_burst_r <= 1'b0;
    end else if (token_accept) begin
      unique case (token.kind)
        RECORD_OPEN: begin
          source_r[token.channel] <= SOURCE_OPEN;
          bursts_r[token.channel] <= '0;
          beats_r[token.channel]  <= '0;
        end
        RECORD_DATA: begin
          beats_r[token.channel] <= beats_r[token.channel] + 1'b1;
          if (token.burst_first) begin
            bursts_r[token.channel] <= bursts_r[token.channel] + 1'b1;
            burst_channel_r <= token.channel;
            burst_beats_r <= 5'd1;
          end else begin
            burst_beats_r <= burst_beats_r + 1'b1;
          end
          next_beat_r <= token_beat + 1'b1;
          in_burst_r  <= !token.burst_last;
          if (token.burst_last && token.final_codeword) begin
            source_r[token.channel] <= SOURCE_FINAL;
          end
        end
        default: source_r[token.channel] <= SOURCE_IDLE;
      endcase
    end
  end

  // DMA
  logic awready;
  logic wready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic bvalid;
  logic header_error;
  chan_t header_error_channel;
  ring_index_t header_error_index;
  logic [RECORD_SEQ_W-1:0] header_error_sequence;
  logic irq_records;
  chan_event_t ring_full_drop;
  chan_event_t bus_error;
  chan_event_t record_done;

  lrx_dma u_dma (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_cfg                  (cfg),
      .i_valid                (token_valid),
      .i_token                (token),
      .o_ready                (token_ready),
      .o_awid                 (awid),
      .o_awaddr               (awaddr),
      .o_awlen                (awlen),
      .o_awsize               (awsize),
      .o_awburst              (awburst),
      .o_awlock               (awlock),
      .o_awcache              (awcache),
      .o_awprot               (awprot),
      .o_awqos                (awqos),
      .o_awvalid              (awvalid),
      .i_awready              (awready),
      .o_wdata                (wdata),
      .o_wstrb                (wstrb),
      .o_wlast                (wlast),
      .o_wvalid               (wvalid),
      .i_wready               (wready),
      .i_bid                  (i_bid),
      .i_bresp                (i_bresp),
      .i_bvalid               (bvalid),
      .o_bready               (bready),
      .o_alloc_index          (alloc_index),
      .o_done_index           (done_index),
      .o_dma_idle             (dma_idle),
      .o_header_error         (header_error),
      .o_header_error_channel (header_error_channel),
      .o_header_error_index   (header_error_index),
      .o_header_error_sequence(header_error_sequence),
      .o_irq_records          (irq_records),
      .o_ring_full_drop       (ring_full_drop),
      .o_bus_error            (bus_error),
      .o_record_done          (record_done)
  );

  // AXI slave: a response only for a burst whose address and last beat have
  // both been taken in an earlier cycle
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [LIST_W-1:0] list_count_r;
  logic [LIST_W-1:0] data_owed_r;
  logic [LIST_W-1:0] responses_owed_r;
  logic [AXI_ADDR_W-1:0] list_addr_r[OUTSTANDING];
  logic [7:0] list_len_r[OUTSTANDING];
  logic [1:0] list_head_r;
  logic [1:0] list_tail_r;
  logic [1:0] data_head_r;
  logic [4:0] beat_r;

  // A prompt slave is always ready and answers as early as it may
  assign awready = PROMPT_SLAVE || i_awready;
  assign wready  = PROMPT_SLAVE || i_wready;
  assign bvalid  = (PROMPT_SLAVE || i_bvalid) && responses_owed_r != '0;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  // Outstanding bursts: address, length, whose data is next and which are
  // fully written but not answered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_count_r     <= '0;
      data_owed_r      <= '0;
      responses_owed_r <= '0;
      list_head_r      <= '0;
      list_tail_r      <= '0;
      data_head_r      <= '0;
      beat_r           <= '0;
    end else begin
      list_count_r <= list_count_r + LIST_W'(aw_fire) - LIST_W'(b_fire);
      data_owed_r <= data_owed_r + LIST_W'(aw_fire) - LIST_W'(w_fire && wlast);
      responses_owed_r <= responses_owed_r + LIST_W'(w_fire && wlast) - LIST_W'(b_fire);
      if (aw_fire) begin
        list_addr_r[list_tail_r] <= awaddr;
        list_len_r[list_tail_r] <= awlen;
        list_tail_r <= list_tail_r + 1'b1;
      end
      if (b_fire) begin
        list_head_r <= list_head_r + 1'b1;
      end
      if (w_fire) begin
        if (wlast) begin
          beat_r <= '0;
          data_head_r <= data_head_r + 1'b1;
        end else begin
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  // Ownership of an address: its channel's ring, at a position the DMA owns
  function automatic logic owned(
      input logic [AXI_ADDR_W-1:0] address, input logic [NUM_CHANNELS-1:0][HIGH_W-1:0] high,
      input logic [NUM_CHANNELS-1:0][POSITION_W-1:0] low, input logic [NUM_CHANNELS-1:0][3:0] size,
      input ring_index_t [NUM_CHANNELS-1:0] alloc, input ring_index_t [NUM_CHANNELS-1:0] done);
    chan_t channel;
    logic [POSITION_W-1:0] position;
    logic [POSITION_W-1:0] mask;
    logic [POSITION_W-1:0] from_done;
    channel = address[22:19];
    position = address[18:11] - low[channel];
    mask = POSITION_W'(ring_slots(size[channel]) - 1'b1);
    from_done = (position - done[channel][POSITION_W-1:0]) & mask;
    return address[31:23] == high[channel] && (position & ~mask) == '0
        && ring_index_t'(from_done) < ring_index_t'(alloc[channel] - done[channel]);
  endfunction

  logic aw_owned;
  logic [OUTSTANDING-1:0] list_live;
  logic [OUTSTANDING-1:0] list_owned;
  logic [NUM_CHANNELS-1:0] room_kept;
  logic [NUM_CHANNELS-1:0] done_behind_alloc;
  logic aw_shape_ok;
  logic wlast_right;

  assign aw_owned = owned(awaddr, high_r, low_r, size_r, alloc_index, done_index);

  for (genvar k = 0; k < OUTSTANDING; k++) begin : g_list
    assign list_live[k]  = LIST_W'(2'(2'(k) - list_head_r)) < list_count_r;
    assign list_owned[k] = owned(list_addr_r[k], high_r, low_r, size_r, alloc_index, done_index);
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ring
    assign room_kept[c] = 17'(ring_index_t'(alloc_index[c] - free_r[c])) <= 17'(ring_slots(
        size_r[c]
    ));
    assign done_behind_alloc[c] = ring_index_t'(done_index[c] - free_r[c])
        <= ring_index_t'(alloc_index[c] - free_r[c]);
  end

  assign aw_shape_ok = awlen < 8'(AXI_MAX_BEATS) && awaddr[3:0] == '0 && awsize == 3'd4
      && awburst == 2'd1 && 12'(awaddr[SLOT_OFFSET_W-1:0]) + 12'(awlen) * 12'd16 + 12'd16 <= 12'(SLOT_BYTES);
  assign wlast_right = wlast == (8'(beat_r) == list_len_r[data_head_r]);

  // Payloads held under a stall
  logic aw_stall_r;
  logic w_stall_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [7:0] awlen_r;
  logic wlast_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_stall_r <= 1'b0;
      w_stall_r  <= 1'b0;
    end else begin
      aw_stall_r <= awvalid && !awready;
      w_stall_r  <= wvalid && !wready;
    end
    awaddr_r <= awaddr;
    awlen_r  <= awlen;
    wlast_r  <= wlast;
  end

  // Data beats on W. Headers go to slot offset 0, so a burst that starts
  // further into its slot carries payload, which only the write-data buffer
  // supplies.
  logic data_beat_written;
  logic data_written_r;

  assign data_beat_written = w_fire && list_addr_r[data_head_r][SLOT_OFFSET_W-1:0] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_written_r <= 1'b0;
    end else if (data_beat_written) begin
      data_written_r <= 1'b1;
    end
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

  // Reachability: a buffered data beat written on W and, with ALL_COVERS, a
  // record completed, one completed after a data beat, a slot written on the
  // second pass around its ring, a frame dropped for a full ring and a ring
  // written again after it was used
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      cover (data_beat_written);
      if (ALL_COVERS) begin
        cover (record_done.valid);
        cover (record_done.valid && data_written_r);
        cover (ring_write && alloc_index[ring_channel] != '0);
        cover (awvalid && alloc_index[awaddr[22:19]] > ring_index_t'(ring_slots(
            size_r[awaddr[22:19]]
        )));
        cover (ring_full_drop.valid);
      end
    end
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      // Ring indices
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        assert (room_kept[channel]);
        assert (done_behind_alloc[channel]);
      end

      // Addresses in owned slots, from issue to response
      if (awvalid) assert (aw_owned);
      for (int k = 0; k < OUTSTANDING; k++) begin
        if (list_live[k]) assert (list_owned[k]);
      end

      // Bursts
      assert (32'(list_count_r) + 32'(awvalid) <= OUTSTANDING);
      if (awvalid) assert (aw_shape_ok);
      if (wvalid) assert (data_owed_r != '0);
      if (w_fire) assert (wlast_right);
      if (aw_stall_r) assert (awvalid && awaddr == awaddr_r && awlen == awlen_r);
      if (w_stall_r) assert (wvalid && wlast == wlast_r);
      assert (bready);
    end
  end
`else
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ring_props
    assert property (@(posedge i_clk) disable iff (!i_rst_n) room_kept[c])
    else $error("channel %0d allocated beyond its free index", c);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) done_behind_alloc[c])
    else $error("channel %0d done index passed its alloc index", c);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) awvalid |-> aw_owned)
  else $error("write address %h outside the slots its channel owns", awaddr);
  for (genvar k = 0; k < OUTSTANDING; k++) begin : g_list_props
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list_live[k] |-> list_owned[k])
    else $error("outstanding write to %h lost its slot before the response", list_addr_r[k]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(list_count_r) + 32'(awvalid) <= OUTSTANDING)
  else $error("more than %0d bursts outstanding", OUTSTANDING);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awvalid |-> aw_shape_ok)
  else $error("burst at %h of length %0d has the wrong shape", awaddr, awlen);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wvalid |-> data_owed_r != '0)
  else $error("write data ahead of its address");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> wlast_right)
  else
    $error(
        "WLAST %0d on beat %0d of a burst of length %0d", wlast, beat_r, list_len_r[data_head_r]
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_stall_r |-> awvalid && awaddr == awaddr_r && awlen == awlen_r)
  else $error("AW changed under a stall");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_stall_r |-> wvalid && wlast == wlast_r)
  else $error("WVALID or WLAST changed under a stall");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bready)
  else $error("BREADY low out of reset");
`endif

endmodule
