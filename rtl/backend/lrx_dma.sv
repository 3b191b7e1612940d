// Record DMA. Record tokens are registered and decided one per cycle: an OPEN
// takes a ring slot and a record bank, data beats go into a shared 64-beat
// buffer as linked bursts, and a CLOSE parks the record in its bank until its
// data is answered. The issue, write and response submodules then move the
// bursts and headers out over AXI and report completion per channel.

module lrx_dma
  import lrx_pkg::*;
  import lrx_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input backend_cfg_t i_cfg,

    // Record tokens from the payload unit
    input  logic          i_valid,
    input  record_token_t i_token,
    output logic          o_ready,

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

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,
    input  logic                i_bvalid,
    output logic                o_bready,

    // Ring indices and status
    output ring_index_t [NUM_CHANNELS-1:0] o_alloc_index,
    output ring_index_t [NUM_CHANNELS-1:0] o_done_index,
    output logic                           o_dma_idle,
    output logic                           o_header_error,
    output chan_t                          o_header_error_channel,
    output ring_index_t                    o_header_error_index,
    output logic        [RECORD_SEQ_W-1:0] o_header_error_sequence,
    output logic                           o_irq_records,

    // Events
    output chan_event_t o_ring_full_drop,
    output chan_event_t o_bus_error,
    output chan_event_t o_record_done
);

  localparam int STROBE_COUNT_W = $clog2(AXI_STRB_W + 1);

  function automatic logic [STROBE_COUNT_W-1:0] count_strobes(input logic [AXI_STRB_W-1:0] strobe);
    logic [STROBE_COUNT_W-1:0] count;
    count = '0;
    for (int lane = 0; lane < AXI_STRB_W; lane++) begin
      count = count + STROBE_COUNT_W'(strobe[lane]);
    end
    return count;
  endfunction

  // Ring size above 8 is treated as 8
  function automatic logic [RING_LOG2_W-1:0] ring_log2(input logic [RING_LOG2_W-1:0] value);
    return (value > RING_LOG2_W'(MAX_RING_LOG2)) ? RING_LOG2_W'(MAX_RING_LOG2) : value;
  endfunction

  // Submodule connections
  logic                             mid_full;
  logic                             final_full;
  logic                             push_mid;
  logic                             push_final;
  burst_t                           burst;
  logic                             header_issue;
  chan_t                            header_issue_channel;
  logic                             job_valid;
  write_job_t                       job;
  logic                             issue_idle;
  logic                             write_idle;
  logic                             response_idle;
  logic                             response;
  logic                             data_response;
  chan_t                            data_response_channel;
  logic                             data_response_bank;
  logic                             data_response_error;
  logic                             buffer_read;
  entry_t                           buffer_read_entry;
  logic          [  AXI_DATA_W-1:0] buffer_read_data;
  logic          [  AXI_STRB_W-1:0] buffer_read_strobe;
  entry_t                           buffer_read_next;
  logic                             header_read;
  chan_t                            header_read_channel;
  logic                             header_read_bank;
  frame_header_t                    header_read_fields;
  ring_index_t   [NUM_CHANNELS-1:0] done_index;

  // Enable and abort
  logic                             enable_r;
  logic                             abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      abort_r  <= 1'b0;
    end else begin
      enable_r <= i_cfg.dma_enable;
      abort_r  <= enable_r && !i_cfg.dma_enable;
    end
  end

  // Token register
  logic          token_valid_r;
  record_token_t token_r;
  logic          token_done;

  assign o_ready = !token_valid_r || token_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid_r <= 1'b0;
    end else if (o_ready) begin
      token_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      token_r <= i_token;
    end
  end

  // Channel and bank state
  chan_mode_e  [NUM_CHANNELS-1:0]                mode_r;
  chan_mode_e  [NUM_CHANNELS-1:0]                mode_nxt;
  logic        [NUM_CHANNELS-1:0]                current_bank_r;
  logic        [NUM_CHANNELS-1:0]                current_bank_nxt;
  logic        [NUM_CHANNELS-1:0]                head_bank_r;
  logic        [NUM_CHANNELS-1:0]                head_bank_nxt;
  ring_index_t [NUM_CHANNELS-1:0]                alloc_r;
  ring_index_t [NUM_CHANNELS-1:0]                alloc_nxt;
  chan_mask_t                                    room_r;
  chan_mask_t                                    header_ready_r;
  bank_state_e [NUM_CHANNELS-1:0][NUM_BANKS-1:0] bank_state_r;
  bank_state_e [NUM_CHANNELS-1:0][NUM_BANKS-1:0] bank_state_nxt;
  pending_t    [NUM_CHANNELS-1:0][NUM_BANKS-1:0] pending_r;
  pending_t    [NUM_CHANNELS-1:0][NUM_BANKS-1:0] pending_nxt;
  close_info_t [NUM_CHANNELS-1:0][NUM_BANKS-1:0] info_r;
  close_info_t [NUM_CHANNELS-1:0][NUM_BANKS-1:0] info_nxt;
  slot_addr_t  [NUM_CHANNELS-1:0][NUM_BANKS-1:0] slot_addr_r;
  ring_index_t [NUM_CHANNELS-1:0][NUM_BANKS-1:0] slot_index_r;

  // Burst being buffered
  logic                                          assembly_valid_r;
  logic                                          assembly_valid_nxt;
  chan_t                                         assembly_channel_r;
  logic                                          assembly_bank_r;
  entry_t                                        assembly_first_r;
  entry_t                                        assembly_tail_r;
  beat_count_t                                   assembly_beats_r;
  beat_count_t                                   assembly_beats_nxt;
  beat_index_t                                   assembly_offset_r;
  beat_index_t                                   assembly_offset_nxt;

  // Write-data buffer
  logic                                          free_available;
  entry_t                                        free_entry;

  // Token decision
  chan_t                                         channel;
  logic                                          bank;
  logic                                          open_slot;
  logic                                          data_write;
  logic                                          link_write;
  logic                                          drop;
  logic                                          mid_burst_last;

  assign channel = token_r.channel;
  assign bank = current_bank_r[channel];
  assign mid_burst_last = token_r.burst_last && !token_r.final_codeword;

  always_comb begin
    token_done          = 1'b0;
    mode_nxt            = mode_r;
    current_bank_nxt    = current_bank_r;
    head_bank_nxt       = head_bank_r;
    alloc_nxt           = alloc_r;
    bank_state_nxt      = bank_state_r;
    pending_nxt         = pending_r;
    info_nxt            = info_r;
    assembly_valid_nxt  = assembly_valid_r;
    assembly_beats_nxt  = assembly_beats_r;
    assembly_offset_nxt = assembly_offset_r;
    open_slot           = 1'b0;
    data_write          = 1'b0;
    link_write          = 1'b0;
    drop                = 1'b0;
    push_mid            = 1'b0;
    push_final          = 1'b0;
    burst               = '0;

    if (abort_r) begin
      // Queue a partly buffered burst with the beats received so far
      if (assembly_valid_r) begin
        push_final = 1'b1;
        burst.channel = assembly_channel_r;
        burst.bank = assembly_bank_r;
        burst.first_entry = assembly_first_r;
        burst.beats = assembly_beats_r;
        burst.beat_offset = assembly_offset_r;
        pending_nxt[assembly_channel_r][assembly_bank_r] =
            pending_r[assembly_channel_r][assembly_bank_r] + 1'b1;
        assembly_valid_nxt = 1'b0;
      end

      // Close every open record as aborted
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        if (mode_r[index] == MODE_OPEN) begin
          bank_state_nxt[index][current_bank_r[index]] = BANK_CLOSED;
          info_nxt[index][current_bank_r[index]].status = STATUS_ABORTED;
          info_nxt[index][current_bank_r[index]].corrected_bytes = '0;
          info_nxt[index][current_bank_r[index]].failed_codewords = '0;
          info_nxt[index][current_bank_r[index]].errata_corrected = 1'b0;
          info_nxt[index][current_bank_r[index]].conflict = 1'b0;
          current_bank_nxt[index] = !current_bank_r[index];
          mode_nxt[index] = MODE_DISCARD;
        end
      end

    end else if (token_valid_r) begin
      unique case (token_r.kind)
        RECORD_OPEN: begin
          if (!enable_r || !room_r[channel]) begin
            token_done = 1'b1;
            drop = 1'b1;
            mode_nxt[channel] = MODE_DISCARD;
          end else if (bank_state_r[channel][bank] == BANK_FREE) begin
            token_done = 1'b1;
            open_slot = 1'b1;
            bank_state_nxt[channel][bank] = BANK_OPEN;
            info_nxt[channel][bank] = '0;
            alloc_nxt[channel] = alloc_r[channel] + 1'b1;
            mode_nxt[channel] = MODE_OPEN;
          end
        end

        RECORD_DATA: begin
          if (mode_r[channel] != MODE_OPEN) begin
            token_done = 1'b1;
          end else if (free_available && !(mid_burst_last && mid_full)) begin
            token_done = 1'b1;
            data_write = 1'b1;
            info_nxt[channel][bank].payload_bytes = info_r[channel][bank].payload_bytes
                + PAYLOAD_BYTES_W'(count_strobes(token_r.strobe));

            if (token_r.burst_first) begin
              assembly_valid_nxt  = 1'b1;
              assembly_beats_nxt  = beat_count_t'(1);
              assembly_offset_nxt = token_r.offset[SLOT_OFFSET_W-1:BEAT_BYTES_LOG2];
            end else begin
              link_write = 1'b1;
              assembly_beats_nxt = assembly_beats_r + 1'b1;
            end

            if (token_r.burst_last) begin
              assembly_valid_nxt = 1'b0;
              push_mid = !token_r.final_codeword;
              push_final = token_r.final_codeword;
              burst.channel = channel;
              burst.bank = bank;
              burst.first_entry = token_r.burst_first ? free_entry : assembly_first_r;
              burst.beats = assembly_beats_nxt;
              burst.beat_offset = assembly_offset_nxt;
              pending_nxt[channel][bank] = pending_r[channel][bank] + 1'b1;
            end
          end
        end

        RECORD_CLOSE: begin
          token_done = 1'b1;
          if (mode_r[channel] == MODE_OPEN) begin
            bank_state_nxt[channel][bank] = BANK_CLOSED;
            info_nxt[channel][bank].status = token_r.status;
            info_nxt[channel][bank].corrected_bytes = token_r.corrected_bytes;
            info_nxt[channel][bank].failed_codewords = token_r.failed_codewords;
            info_nxt[channel][bank].errata_corrected = token_r.errata_corrected;
            info_nxt[channel][bank].conflict = token_r.conflict;
            current_bank_nxt[channel] = !bank;
          end
          mode_nxt[channel] = MODE_IDLE;
        end

        default: begin
          token_done = 1'b1;
        end
      endcase
    end

    // Header issued, then its first beat read frees the bank
    if (header_issue) begin
      bank_state_nxt[header_issue_channel][head_bank_r[header_issue_channel]] = BANK_HEADER;
      head_bank_nxt[header_issue_channel] = !head_bank_r[header_issue_channel];
    end
    if (header_read) begin
      bank_state_nxt[header_read_channel][header_read_bank] = BANK_FREE;
    end

    // Data responses
    if (data_response) begin
      pending_nxt[data_response_channel][data_response_bank] =
          pending_nxt[data_response_channel][data_response_bank] - 1'b1;
      if (data_response_error) begin
        info_nxt[data_response_channel][data_response_bank].data_error = 1'b1;
      end
    end

    for (int index = 0; index < NUM_CHANNELS; index++) begin
      if (i_cfg.ring_reset[index]) begin
        alloc_nxt[index] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r           <= '{default: MODE_IDLE};
      current_bank_r   <= '0;
      head_bank_r      <= '0;
      alloc_r          <= '0;
      room_r           <= '0;
      header_ready_r   <= '0;
      bank_state_r     <= '{default: '{default: BANK_FREE}};
      pending_r        <= '0;
      info_r           <= '0;
      assembly_valid_r <= 1'b0;
    end else begin
      mode_r           <= mode_nxt;
      current_bank_r   <= current_bank_nxt;
      head_bank_r      <= head_bank_nxt;
      alloc_r          <= alloc_nxt;
      bank_state_r     <= bank_state_nxt;
      pending_r        <= pending_nxt;
      info_r           <= info_nxt;
      assembly_valid_r <= assembly_valid_nxt;

      for (int index = 0; index < NUM_CHANNELS; index++) begin
        room_r[index] <= ((alloc_r[index] - i_cfg.free_index[index]) >> ring_log2(
            i_cfg.ring_log2_slots[index]
        )) == '0;
        header_ready_r[index] <= bank_state_r[index][head_bank_r[index]] == BANK_CLOSED
            && pending_r[index][head_bank_r[index]] == '0;
      end
    end
  end

  // Slot of a new record
  slot_addr_t open_slot_addr;
  logic [MAX_RING_LOG2-1:0] slot_mask;

  assign slot_mask = MAX_RING_LOG2'((1 << ring_log2(i_cfg.ring_log2_slots[channel])) - 1);
  assign open_slot_addr = i_cfg.ring_base[channel][AXI_ADDR_W-1:SLOT_OFFSET_W]
      + SLOT_ADDR_W'(alloc_r[channel][MAX_RING_LOG2-1:0] & slot_mask);

  always_ff @(posedge i_clk) begin
    if (open_slot) begin
      slot_addr_r[channel][bank]  <= open_slot_addr;
      slot_index_r[channel][bank] <= alloc_r[channel];
    end
  end

  // Assembly fields that need no reset
  always_ff @(posedge i_clk) begin
    if (data_write) begin
      assembly_tail_r   <= free_entry;
      assembly_beats_r  <= assembly_beats_nxt;
      assembly_offset_r <= assembly_offset_nxt;
      if (token_r.burst_first) begin
        assembly_channel_r <= channel;
        assembly_bank_r    <= bank;
        assembly_first_r   <= free_entry;
      end
    end
  end

  lrx_dma_buffer u_buffer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_free_available(free_available),
      .o_free_entry    (free_entry),
      .i_write         (data_write),
      .i_write_data    (token_r.data),
      .i_write_strobe  (token_r.strobe),
      .i_link          (link_write),
      .i_link_from     (assembly_tail_r),
      .i_read          (buffer_read),
      .i_read_entry    (buffer_read_entry),
      .o_read_data     (buffer_read_data),
      .o_read_strobe   (buffer_read_strobe),
      .o_read_next     (buffer_read_next)
  );

  // Header fields of every bank
  lrx_ram_1r1w #(
      .DEPTH(HEADER_RAM_DEPTH),
      .WIDTH(FRAME_HEADER_W)
  ) u_header_ram (
      .i_clk    (i_clk),
      .i_wr_en  (open_slot),
      .i_wr_addr({channel, bank}),
      .i_wr_data(token_r.header),
      .i_rd_en  (header_read),
      .i_rd_addr({header_read_channel, header_read_bank}),
      .o_rd_data(header_read_fields)
  );

  // Address issue
  lrx_dma_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push_mid      (push_mid),
      .i_push_final    (push_final),
      .i_burst         (burst),
      .o_mid_full      (mid_full),
      .o_final_full    (final_full),
      .i_header_ready  (header_ready_r),
      .i_head_bank     (head_bank_r),
      .i_slot_addr     (slot_addr_r),
      .i_slot_index    (slot_index_r),
      .o_header_issue  (header_issue),
      .o_header_channel(header_issue_channel),
      .i_response      (response),
      .o_awid          (o_awid),
      .o_awaddr        (o_awaddr),
      .o_awlen         (o_awlen),
      .o_awsize        (o_awsize),
      .o_awburst       (o_awburst),
      .o_awlock        (o_awlock),
      .o_awcache       (o_awcache),
      .o_awprot        (o_awprot),
      .o_awqos         (o_awqos),
      .o_awvalid       (o_awvalid),
      .i_awready       (i_awready),
      .o_job_valid     (job_valid),
      .o_job           (job),
      .o_idle          (issue_idle)
  );

  // Write data
  lrx_dma_write u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (job_valid),
      .i_job           (job),
      .o_buffer_read   (buffer_read),
      .o_buffer_entry  (buffer_read_entry),
      .i_buffer_data   (buffer_read_data),
      .i_buffer_strobe (buffer_read_strobe),
      .i_link_next     (buffer_read_next),
      .o_header_read   (header_read),
      .o_header_channel(header_read_channel),
      .o_header_bank   (header_read_bank),
      .i_header_info   (info_r[header_read_channel][header_read_bank]),
      .i_header_fields (header_read_fields),
      .o_wdata         (o_wdata),
      .o_wstrb         (o_wstrb),
      .o_wlast         (o_wlast),
      .o_wvalid        (o_wvalid),
      .i_wready        (i_wready),
      .o_idle          (write_idle)
  );

  // Write responses
  lrx_dma_response u_response (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_irq_count            (i_cfg.irq_count),
      .i_irq_timeout          (i_cfg.irq_timeout),
      .i_header_error_clear   (i_cfg.header_error_clear),
      .i_ring_reset           (i_cfg.ring_reset),
      .i_job_valid            (job_valid),
      .i_job                  (job),
      .i_bresp                (i_bresp),
      .i_bvalid               (i_bvalid),
      .o_bready               (o_bready),
      .o_response             (response),
      .o_data_response        (data_response),
      .o_data_channel         (data_response_channel),
      .o_data_bank            (data_response_bank),
      .o_data_error           (data_response_error),
      .o_done_index           (done_index),
      .o_header_error         (o_header_error),
      .o_header_error_channel (o_header_error_channel),
      .o_header_error_index   (o_header_error_index),
      .o_header_error_sequence(o_header_error_sequence),
      .o_irq_records          (o_irq_records),
      .o_bus_error            (o_bus_error),
      .o_record_done          (o_record_done),
      .o_idle                 (response_idle)
  );

  // Idle and events
  logic        all_banks_free;
  logic        idle_r;
  chan_event_t drop_r;

  always_comb begin
    all_banks_free = 1'b1;
    for (int index = 0; index < NUM_CHANNELS; index++) begin
      for (int bank_index = 0; bank_index < NUM_BANKS; bank_index++) begin
        if (bank_state_r[index][bank_index] != BANK_FREE) begin
          all_banks_free = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= 1'b1;
      drop_r <= '0;
    end else begin
      idle_r <= all_banks_free && !assembly_valid_r && issue_idle && write_idle && response_idle;
      drop_r.valid <= drop;
      drop_r.channel <= channel;
    end
  end

  assign o_alloc_index = alloc_r;
  assign o_done_index = done_index;
  assign o_dma_idle = idle_r;
  assign o_ring_full_drop = drop_r;

  // The ID is ignored because every burst uses ID zero
  logic unused_inputs;
  assign unused_inputs = ^{i_bid, final_full, i_cfg};

`ifndef SYNTHESIS
  logic token_decided;
  assign token_decided = token_valid_r && token_done && !abort_r;

  // Token protocol
  open_on_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   token_decided && token_r.kind == RECORD_OPEN |-> mode_r[channel] == MODE_IDLE)
  else $error("lrx_dma: OPEN on channel %0d inside a record", channel);

  inside_record_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   token_decided && token_r.kind != RECORD_OPEN |-> mode_r[channel] != MODE_IDLE)
  else $error("lrx_dma: DATA or CLOSE on channel %0d outside a record", channel);

  burst_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   data_write && token_r.burst_first |-> !assembly_valid_r)
  else $error("lrx_dma: burst on channel %0d starts inside another burst", channel);

  burst_continue_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   data_write && !token_r.burst_first |->
                   assembly_valid_r && assembly_channel_r == channel
                   && token_r.offset[SLOT_OFFSET_W-1:BEAT_BYTES_LOG2]
                      == assembly_offset_r + BEAT_INDEX_W'(assembly_beats_r))
  else $error("lrx_dma: beat on channel %0d does not continue its burst", channel);

  close_outside_burst_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   token_decided && token_r.kind == RECORD_CLOSE
                   && mode_r[channel] == MODE_OPEN |->
                   !(assembly_valid_r && assembly_channel_r == channel))
  else $error("lrx_dma: CLOSE on channel %0d inside a burst", channel);

  // Queues and counters
  final_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_final |-> !final_full)
  else $error("lrx_dma: final queue overflow");

  pending_overflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   push_mid || push_final |-> pending_r[burst.channel][burst.bank] != '1)
  else $error("lrx_dma: unanswered burst count overflow");

  pending_underflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   data_response |-> pending_r[data_response_channel][data_response_bank] != '0)
  else $error("lrx_dma: data response for a record with nothing outstanding");

  ring_reset_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_cfg.ring_reset != '0 |-> !enable_r && idle_r)
  else $error("lrx_dma: ring reset while the DMA is enabled or busy");

  // Every write lands in a slot the DMA owns, at its ring address
  ring_index_t                     owned;
  ring_index_t                     offset_in_ring;
  logic        [  SLOT_ADDR_W-1:0] expected_slot_addr;
  logic        [MAX_RING_LOG2-1:0] job_mask;

  assign owned = alloc_r[job.channel] - done_index[job.channel];
  assign offset_in_ring = job.index - done_index[job.channel];
  assign job_mask = MAX_RING_LOG2'((1 << ring_log2(i_cfg.ring_log2_slots[job.channel])) - 1);
  assign expected_slot_addr = i_cfg.ring_base[job.channel][AXI_ADDR_W-1:SLOT_OFFSET_W]
      + SLOT_ADDR_W'(job.index[MAX_RING_LOG2-1:0] & job_mask);

  owned_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |-> offset_in_ring < owned)
  else
    $error(
        "lrx_dma: write to ring index %0d of channel %0d outside [%0d, %0d)",
        job.index,
        job.channel,
        done_index[job.channel],
        alloc_r[job.channel]
    );

  slot_address_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_valid |-> o_awaddr[AXI_ADDR_W-1:SLOT_OFFSET_W] == expected_slot_addr)
  else $error("lrx_dma: address %h is not the slot of ring index %0d", o_awaddr, job.index);

  slot_crossing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |->
                   32'(o_awaddr[SLOT_OFFSET_W-1:0]) + (32'(o_awlen) + 1) * AXI_STRB_W <= SLOT_BYTES
                   && o_awlen < 8'(AXI_MAX_BEATS) && o_awaddr[BEAT_BYTES_LOG2-1:0] == '0)
  else $error("lrx_dma: burst at %h of %0d beats crosses its slot", o_awaddr, o_awlen + 1);

  // WLAST on the last beat only, beat count = AWLEN + 1, W never ahead of AW
  int unsigned aw_lengths[$];
  int unsigned w_beat;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_lengths.delete();
      w_beat <= 0;
    end else begin
      if (o_wvalid && i_wready) begin
        if (aw_lengths.size() == 0) begin
          $error("lrx_dma: write data before its address");
        end else begin
          if (o_wlast != (w_beat == aw_lengths[0])) begin
            $error("lrx_dma: WLAST %0d on beat %0d of a %0d-beat burst", o_wlast, w_beat,
                   aw_lengths[0] + 1);
          end
          if (o_wlast || w_beat == aw_lengths[0]) begin
            void'(aw_lengths.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end
      if (o_awvalid && i_awready) begin
        aw_lengths.push_back(int'(o_awlen));
      end
    end
  end

  axi_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |=> !i_rst_n |-> !o_awvalid && !o_wvalid)
  else $error("lrx_dma: AXI valid high during reset");
`endif

endmodule
