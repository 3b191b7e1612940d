// APB register block: settings, ring registers, interrupts and event counters
//
// Every transfer completes in its first access cycle. We decode the address,
// check the write and select the read data in the APB setup cycle and register
// them, so the access cycle only applies the result. A counter read clears the
// counter. Ring registers are refused while the DMA is enabled or busy, and a
// free index that would pass the completion index is refused.
module lrx_regs
  import lrx_pkg::*;
  import lrx_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,

    // Settings out, events and status in
    output frontend_cfg_t   o_frontend_cfg,
    output backend_cfg_t    o_backend_cfg,
    input  backend_events_t i_events,
    input  backend_status_t i_status,
    input  logic            i_input_overrun,
    output logic            o_irq
);

  localparam int NUM_COUNTERS = 12;
  localparam int COUNTER_W = 32;
  localparam int IRQ_BITS = 4;
  localparam logic [APB_ADDR_W-1:0] PHASE_BLOCK = 12'h100;
  localparam logic [APB_ADDR_W-1:0] CANCEL_BLOCK = ADDR_CANCEL_CTRL;
  localparam logic [APB_ADDR_W-1:0] RING_BLOCK = 12'h200;
  localparam logic [APB_ADDR_W-1:0] COUNTER_BLOCK = 12'h400;
  localparam int RING_STRIDE_LOG2 = 5;
  localparam int COUNTER_STRIDE_LOG2 = 6;
  localparam int HALF_RING_SPAN = 32768;

  typedef enum logic [3:0] {
    COUNT_BURSTS    = 4'd0,
    COUNT_LOCKS     = 4'd1,
    COUNT_RECORDS   = 4'd2,
    COUNT_CRC_FAIL  = 4'd3,
    COUNT_CAND_OVER = 4'd4,
    COUNT_RING_FULL = 4'd5,
    COUNT_OVERRUN   = 4'd6,
    COUNT_ABORTED   = 4'd7,
    COUNT_FAILED_CW = 4'd8,
    COUNT_BUS_ERROR = 4'd9,
    COUNT_ERRATA_CW = 4'd10,
    COUNT_CONFLICT  = 4'd11
  } counter_e;

  // Settings
  chan_mask_t                        chan_enable_r;
  chan_mask_t                        antenna_enable_r    [NUM_ANTENNAS];
  logic                              dma_enable_r;
  power_t                            ramp_delta_r;
  power_t                            squelch_open_r;
  power_t                            squelch_close_r;
  logic           [            15:0] squelch_hang_r;
  logic           [            15:0] bridge_time_r;
  logic           [             3:0] noise_shift_r;
  logic           [  SYNC_MAG_W-1:0] sync_threshold_r;
  logic           [SEARCH_LEN_W-1:0] search_length_r;
  logic                              erasure_enable_r;
  reliability_t                      erasure_threshold_r;
  erasure_count_t                    erasure_max_r;
  logic           [    IRQ_BITS-1:0] irq_status_r;
  logic           [    IRQ_BITS-1:0] irq_enable_r;
  logic           [             7:0] irq_count_r;
  logic           [            23:0] irq_timeout_r;
  cancel_step_t                      cancel_fast_r;
  cancel_step_t                      cancel_slow_r;
  chan_mask_t                        cancel_status_r;
  phase_t                            phase_inc_r         [NUM_CHANNELS];
  chan_mask_t                        cancel_enable_r;
  chan_t                             cancel_source_r     [NUM_CHANNELS];
  chan_mask_t                        retune_r;
  logic           [  AXI_ADDR_W-1:0] ring_base_r         [NUM_CHANNELS];
  logic           [ RING_LOG2_W-1:0] ring_size_r         [NUM_CHANNELS];
  ring_index_t                       ring_free_r         [NUM_CHANNELS];
  logic           [   COUNTER_W-1:0] counter_r           [NUM_COUNTERS] [NUM_CHANNELS];
  logic                              header_error_seen_r;
  logic                              irq_r;

  // APB decode
  logic                              setup;
  logic                              access;
  logic                              write_access;
  chan_t                             phase_channel;
  chan_t                             cancel_channel;
  chan_t                             ring_channel;
  logic           [             2:0] ring_field;
  chan_t                             counter_channel;
  logic           [             3:0] counter_field;
  logic                              in_phase_block;
  logic                              in_cancel_block;
  logic                              in_ring_block;
  logic                              in_counter_block;
  logic                              address_ok_r;
  logic                              write_refused_r;
  logic           [  APB_DATA_W-1:0] read_data_r;
  logic                              counter_pending_r;
  logic           [  APB_DATA_W-1:0] byte_mask;

  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign in_phase_block = (i_paddr & 12'hF00) == PHASE_BLOCK && i_paddr[7:6] == 2'b00;
  assign in_cancel_block = (i_paddr & 12'hFC0) == CANCEL_BLOCK;
  assign in_ring_block = (i_paddr & 12'hE00) == RING_BLOCK;
  assign in_counter_block = (i_paddr & 12'hC00) == COUNTER_BLOCK;
  assign phase_channel = i_paddr[5:2];
  assign cancel_channel = i_paddr[5:2];
  assign ring_channel = i_paddr[RING_STRIDE_LOG2+CHAN_W-1:RING_STRIDE_LOG2];
  assign ring_field = i_paddr[4:2];
  assign counter_channel = i_paddr[COUNTER_STRIDE_LOG2+CHAN_W-1:COUNTER_STRIDE_LOG2];
  assign counter_field = i_paddr[5:2];

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  assign o_pready = access && i_rst_n;
  assign write_access = access && i_pwrite;

  // Address map check and write refusal
  logic address_ok;
  logic word_aligned;
  localparam int DMA_SETTLE = 4;
  localparam int SETTLE_W = 3;
  logic [SETTLE_W-1:0] settle_count_r;
  logic dma_settled;
  logic dma_quiet;
  logic ring_locked;
  logic write_refused;
  ring_index_t free_value;
  ring_index_t free_ahead;

  // Every register is a whole word, so bits 1 to 0 must be zero in every block
  assign word_aligned = i_paddr[1:0] == 2'b00;

  always_comb begin
    address_ok = 1'b0;
    if (!word_aligned) begin
      address_ok = 1'b0;
    end else if (in_phase_block || in_cancel_block) begin
      address_ok = 1'b1;
    end else if (in_ring_block) begin
      address_ok = ring_field <= 3'd4;
    end else if (in_counter_block) begin
      address_ok = counter_field < 4'(NUM_COUNTERS);
    end else begin
      unique case (i_paddr)
        ADDR_ID, ADDR_CHAN_ENABLE, ADDR_ANT_ENABLE, ADDR_DMA_CTRL, ADDR_DMA_STATUS, ADDR_RAMP_DELTA,
        ADDR_SQUELCH_OPEN, ADDR_SQUELCH_CLOSE, ADDR_SQUELCH_HANG, ADDR_BRIDGE_TIME,
        ADDR_NOISE_SHIFT, ADDR_SYNC_THRESHOLD, ADDR_SEARCH_LENGTH, ADDR_IRQ_STATUS,
        ADDR_IRQ_ENABLE, ADDR_IRQ_COUNT, ADDR_IRQ_TIMEOUT, ADDR_HDR_ERR, ADDR_HDR_ERR_SEQ,
        ADDR_ERASURE_CTRL, ADDR_CANCEL_STEP, ADDR_CANCEL_STATUS:
        address_ok = 1'b1;
        default: address_ok = 1'b0;
      endcase
    end
  end

  // The DMA decides a record open on its registered enable and reports idle a
  // cycle after the decision, so an open taken just before the disable shows
  // up in the idle flag only a few cycles later. We hold the rings locked and
  // report busy until the disable has settled for DMA_SETTLE cycles.
  assign dma_settled = settle_count_r == SETTLE_W'(DMA_SETTLE);
  assign dma_quiet   = !dma_enable_r && dma_settled && i_status.dma_idle;
  assign ring_locked = !dma_quiet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_count_r <= SETTLE_W'(DMA_SETTLE);
    end else if (dma_enable_r) begin
      settle_count_r <= '0;
    end else if (!dma_settled) begin
      settle_count_r <= settle_count_r + 1'b1;
    end
  end

  // RING_FREE is checked on the value it would hold after the strobes, the
  // same value the access cycle writes
  assign free_value = (ring_free_r[ring_channel] & ~byte_mask[RING_INDEX_W-1:0])
      | (i_pwdata[RING_INDEX_W-1:0] & byte_mask[RING_INDEX_W-1:0]);
  assign free_ahead = free_value - i_status.done_index[ring_channel];

  always_comb begin
    write_refused = 1'b0;
    if (in_ring_block) begin
      unique case (ring_field)
        3'd0: write_refused = ring_locked || i_pwdata[SLOT_OFFSET_W-1:0] != '0;
        3'd1:
        write_refused = ring_locked || i_pwdata[RING_LOG2_W-1:0] > 4'(MAX_RING_LOG2)
                              || i_pwdata[APB_DATA_W-1:RING_LOG2_W] != '0;
        3'd2: write_refused = free_ahead != '0 && free_ahead < ring_index_t'(HALF_RING_SPAN);
        default: write_refused = 1'b0;
      endcase
    end
  end

  assign o_pslverr = o_pready && (!address_ok_r || (i_pwrite && write_refused_r));

  logic write_ok;
  assign write_ok = write_access && address_ok_r && !write_refused_r;

  // Single registers
  logic [IRQ_BITS-1:0] irq_set;
  logic                hdr_err_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_STATUS_RECORDS_LSB] = i_status.irq_records;
    irq_set[IRQ_STATUS_HEADER_ERROR_LSB] = i_status.header_error && !header_error_seen_r;
    irq_set[IRQ_STATUS_BUS_ERROR_LSB] = i_events.bus_error.valid;
    irq_set[IRQ_STATUS_INPUT_OVERRUN_LSB] = i_input_overrun;
  end

  assign hdr_err_clear = write_ok && i_paddr == ADDR_HDR_ERR && i_pstrb[0]
      && i_pwdata[HDR_ERR_VALID_LSB];

  // Canceller saturation, set and clear per channel
  chan_mask_t saturation_set;
  chan_mask_t saturation_clear;

  always_comb begin
    saturation_set = '0;
    if (i_events.cancel_saturation.valid) begin
      saturation_set[i_events.cancel_saturation.channel] = 1'b1;
    end
  end

  assign saturation_clear = (write_ok && i_paddr == ADDR_CANCEL_STATUS)
      ? i_pwdata[NUM_CHANNELS-1:0] & byte_mask[NUM_CHANNELS-1:0] : '0;

  // Erasure maximum, stored clamped to 1 to ERASURE_MAX
  erasure_count_t erasure_max_write;

  always_comb begin
    erasure_max_write = i_pwdata[ERASURE_CTRL_MAX_LSB+:ERASURE_CTRL_MAX_WIDTH];
    if (erasure_max_write == '0) begin
      erasure_max_write = erasure_count_t'(1);
    end else if (erasure_max_write > erasure_count_t'(ERASURE_MAX)) begin
      erasure_max_write = erasure_count_t'(ERASURE_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_enable_r               <= CHAN_ENABLE_ENABLE_RESET;
      antenna_enable_r[ANTENNA_A] <= ANT_ENABLE_A_RESET;
      antenna_enable_r[ANTENNA_B] <= ANT_ENABLE_B_RESET;
      dma_enable_r                <= DMA_CTRL_ENABLE_RESET;
      ramp_delta_r                <= RAMP_DELTA_VALUE_RESET;
      squelch_open_r              <= SQUELCH_OPEN_VALUE_RESET;
      squelch_close_r             <= SQUELCH_CLOSE_VALUE_RESET;
      squelch_hang_r              <= SQUELCH_HANG_SAMPLES_RESET;
      bridge_time_r               <= BRIDGE_TIME_SAMPLES_RESET;
      noise_shift_r               <= NOISE_SHIFT_SHIFT_RESET;
      sync_threshold_r            <= SYNC_THRESHOLD_VALUE_RESET;
      search_length_r             <= SEARCH_LENGTH_SYMBOLS_RESET;
      erasure_enable_r            <= ERASURE_CTRL_ENABLE_RESET;
      erasure_threshold_r         <= ERASURE_CTRL_THRESHOLD_RESET;
      erasure_max_r               <= ERASURE_CTRL_MAX_RESET;
      irq_status_r                <= '0;
      irq_enable_r                <= IRQ_ENABLE_MASK_RESET;
      irq_count_r                 <= IRQ_COUNT_RECORDS_RESET;
      irq_timeout_r               <= IRQ_TIMEOUT_CYCLES_RESET;
      cancel_fast_r               <= CANCEL_STEP_FAST_RESET;
      cancel_slow_r               <= CANCEL_STEP_SLOW_RESET;
      cancel_status_r             <= CANCEL_STATUS_SATURATED_RESET;
      header_error_seen_r         <= 1'b0;
      irq_r                       <= 1'b0;
    end else begin
      header_error_seen_r <= i_status.header_error;
      irq_r <= |(irq_status_r & irq_enable_r);

      // W1C, a new event in the same cycle wins
      if (write_ok && i_paddr == ADDR_IRQ_STATUS && i_pstrb[0]) begin
        irq_status_r <= (irq_status_r & ~i_pwdata[IRQ_BITS-1:0]) | irq_set;
      end else begin
        irq_status_r <= irq_status_r | irq_set;
      end

      // W1C, a new saturation in the same cycle wins
      cancel_status_r <= (cancel_status_r & ~saturation_clear) | saturation_set;

      if (write_ok) begin
        unique case (i_paddr)
          ADDR_CHAN_ENABLE:
          chan_enable_r <= (chan_enable_r & ~byte_mask[15:0]) | (i_pwdata[15:0] & byte_mask[15:0]);
          ADDR_ANT_ENABLE: begin
            antenna_enable_r[ANTENNA_A] <= (antenna_enable_r[ANTENNA_A] & ~byte_mask[15:0])
                                           | (i_pwdata[15:0] & byte_mask[15:0]);
            antenna_enable_r[ANTENNA_B] <= (antenna_enable_r[ANTENNA_B] & ~byte_mask[31:16])
                                           | (i_pwdata[31:16] & byte_mask[31:16]);
          end
          ADDR_DMA_CTRL: if (i_pstrb[0]) dma_enable_r <= i_pwdata[DMA_CTRL_ENABLE_LSB];
          ADDR_RAMP_DELTA:
          ramp_delta_r <= (ramp_delta_r & ~byte_mask[15:0]) | (i_pwdata[15:0] & byte_mask[15:0]);
          ADDR_SQUELCH_OPEN:
          squelch_open_r <= (squelch_open_r & ~byte_mask[15:0])
                            | (i_pwdata[15:0] & byte_mask[15:0]);
          ADDR_SQUELCH_CLOSE:
          squelch_close_r <= (squelch_close_r & ~byte_mask[15:0])
                             | (i_pwdata[15:0] & byte_mask[15:0]);
          ADDR_SQUELCH_HANG:
          squelch_hang_r <= (squelch_hang_r & ~byte_mask[15:0])
                            | (i_pwdata[15:0] & byte_mask[15:0]);
          ADDR_BRIDGE_TIME:
          bridge_time_r <= (bridge_time_r & ~byte_mask[15:0]) | (i_pwdata[15:0] & byte_mask[15:0]);
          ADDR_NOISE_SHIFT: if (i_pstrb[0]) noise_shift_r <= i_pwdata[3:0];
          ADDR_SYNC_THRESHOLD:
          sync_threshold_r <= (sync_threshold_r & ~byte_mask[SYNC_MAG_W-1:0])
                              | (i_pwdata[SYNC_MAG_W-1:0] & byte_mask[SYNC_MAG_W-1:0]);
          ADDR_SEARCH_LENGTH: if (i_pstrb[0]) search_length_r <= i_pwdata[SEARCH_LEN_W-1:0];
          ADDR_IRQ_ENABLE: if (i_pstrb[0]) irq_enable_r <= i_pwdata[IRQ_BITS-1:0];
          ADDR_IRQ_COUNT: if (i_pstrb[0]) irq_count_r <= i_pwdata[7:0];
          ADDR_IRQ_TIMEOUT:
          irq_timeout_r <= (irq_timeout_r & ~byte_mask[23:0]) | (i_pwdata[23:0] & byte_mask[23:0]);
          ADDR_ERASURE_CTRL: begin
            if (i_pstrb[0]) begin
              erasure_enable_r <= i_pwdata[ERASURE_CTRL_ENABLE_LSB];
              erasure_threshold_r <= i_pwdata[ERASURE_CTRL_THRESHOLD_LSB+:ERASURE_CTRL_THRESHOLD_WIDTH];
            end
            if (i_pstrb[1]) erasure_max_r <= erasure_max_write;
          end
          ADDR_CANCEL_STEP: begin
            if (i_pstrb[0]) cancel_fast_r <= i_pwdata[CANCEL_STEP_FAST_LSB+:CANCEL_STEP_FAST_WIDTH];
            if (i_pstrb[1]) cancel_slow_r <= i_pwdata[CANCEL_STEP_SLOW_LSB+:CANCEL_STEP_SLOW_WIDTH];
          end
          default: ;
        endcase
      end
    end
  end

  // Per-channel registers
  chan_mask_t ring_reset;

  always_comb begin
    ring_reset = '0;
    if (write_ok && in_ring_block && (ring_field == 3'd0 || ring_field == 3'd1)) begin
      ring_reset[ring_channel] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        phase_inc_r[ch] <= PHASE_INC_VALUE_RESET;
        cancel_enable_r[ch] <= CANCEL_CTRL_ENABLE_RESET;
        cancel_source_r[ch] <= CANCEL_CTRL_SOURCE_RESET;
        ring_base_r[ch] <= RING_BASE_ADDRESS_RESET;
        ring_size_r[ch] <= RING_SIZE_LOG2_SLOTS_RESET;
        ring_free_r[ch] <= RING_FREE_INDEX_RESET;
      end
    end else if (write_ok) begin
      if (in_phase_block) begin
        phase_inc_r[phase_channel] <= (phase_inc_r[phase_channel] & ~byte_mask)
                                      | (i_pwdata & byte_mask);
      end
      if (in_cancel_block && i_pstrb[0]) begin
        cancel_enable_r[cancel_channel] <= i_pwdata[CANCEL_CTRL_ENABLE_LSB];
        cancel_source_r[cancel_channel] <= i_pwdata[CANCEL_CTRL_SOURCE_LSB+:CANCEL_CTRL_SOURCE_WIDTH];
      end
      if (in_ring_block) begin
        unique case (ring_field)
          3'd0: begin
            ring_base_r[ring_channel] <= (ring_base_r[ring_channel] & ~byte_mask)
                                         | (i_pwdata & byte_mask);
            ring_free_r[ring_channel] <= '0;
          end
          3'd1: begin
            if (i_pstrb[0]) ring_size_r[ring_channel] <= i_pwdata[RING_LOG2_W-1:0];
            ring_free_r[ring_channel] <= '0;
          end
          3'd2: ring_free_r[ring_channel] <= free_value;
          default: ;
        endcase
      end
    end
  end

  // Retune pulse. Every accepted PHASE_INC write counts, whatever its
  // strobes, so a rewrite of the same value still clears the canceller taps.
  chan_mask_t retune;

  always_comb begin
    retune = '0;
    if (write_ok && in_phase_block) begin
      retune[phase_channel] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retune_r <= '0;
    end else begin
      retune_r <= retune;
    end
  end

  // Event counters, cleared by a completed read
  chan_event_t counter_event [NUM_COUNTERS];
  logic        counter_clear;

  assign counter_event[COUNT_BURSTS]    = i_events.burst_start;
  assign counter_event[COUNT_LOCKS]     = i_events.sync_lock;
  assign counter_event[COUNT_RECORDS]   = i_events.record_done;
  assign counter_event[COUNT_CRC_FAIL]  = i_events.crc_failure;
  assign counter_event[COUNT_CAND_OVER] = i_events.candidate_overflow;
  assign counter_event[COUNT_RING_FULL] = i_events.ring_full_drop;
  assign counter_event[COUNT_OVERRUN]   = i_events.overrun;
  assign counter_event[COUNT_ABORTED]   = i_events.aborted_frame;
  assign counter_event[COUNT_FAILED_CW] = i_events.failed_codeword;
  assign counter_event[COUNT_BUS_ERROR] = i_events.bus_error;
  assign counter_event[COUNT_ERRATA_CW] = i_events.errata_codeword;
  assign counter_event[COUNT_CONFLICT]  = i_events.conflict;

  assign counter_clear                  = access && !i_pwrite && in_counter_block && address_ok_r;

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          counter_r[k][ch] <= '0;
        end
      end else begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          logic hit;
          logic cleared;
          hit = counter_event[k].valid && counter_event[k].channel == chan_t'(ch);
          cleared = counter_clear && counter_field == 4'(k) && counter_channel == chan_t'(ch);
          if (cleared) begin
            counter_r[k][ch] <= COUNTER_W'(hit) + COUNTER_W'(counter_pending_r);
          end else if (hit) begin
            counter_r[k][ch] <= counter_r[k][ch] + 1'b1;
          end
        end
      end
    end
  end

  // Read data, selected in the setup cycle
  logic [APB_DATA_W-1:0] read_value;
  logic                  counter_hit_now;

  always_comb begin
    read_value = '0;
    begin
      if (in_phase_block) begin
        read_value = phase_inc_r[phase_channel];
      end else if (in_cancel_block) begin
        read_value[CANCEL_CTRL_ENABLE_LSB] = cancel_enable_r[cancel_channel];
        read_value[CANCEL_CTRL_SOURCE_LSB+:CANCEL_CTRL_SOURCE_WIDTH] = cancel_source_r[cancel_channel];
      end else if (in_ring_block) begin
        unique case (ring_field)
          3'd0: read_value = ring_base_r[ring_channel];
          3'd1: read_value = 32'(ring_size_r[ring_channel]);
          3'd2: read_value = 32'(ring_free_r[ring_channel]);
          3'd3: read_value = 32'(i_status.alloc_index[ring_channel]);
          3'd4: read_value = 32'(i_status.done_index[ring_channel]);
          default: read_value = '0;
        endcase
      end else if (in_counter_block) begin
        if (counter_field < 4'(NUM_COUNTERS)) begin
          read_value = counter_r[counter_field][counter_channel];
        end
      end else begin
        unique case (i_paddr)
          ADDR_ID: read_value = ID_VALUE_RESET;
          ADDR_CHAN_ENABLE: read_value = 32'(chan_enable_r);
          ADDR_ANT_ENABLE: read_value = {antenna_enable_r[ANTENNA_B], antenna_enable_r[ANTENNA_A]};
          ADDR_DMA_CTRL: read_value = 32'(dma_enable_r);
          ADDR_DMA_STATUS: read_value = 32'(i_status.dma_idle && (dma_enable_r || dma_settled));
          ADDR_RAMP_DELTA: read_value = 32'(ramp_delta_r);
          ADDR_SQUELCH_OPEN: read_value = 32'(squelch_open_r);
          ADDR_SQUELCH_CLOSE: read_value = 32'(squelch_close_r);
          ADDR_SQUELCH_HANG: read_value = 32'(squelch_hang_r);
          ADDR_BRIDGE_TIME: read_value = 32'(bridge_time_r);
          ADDR_NOISE_SHIFT: read_value = 32'(noise_shift_r);
          ADDR_SYNC_THRESHOLD: read_value = 32'(sync_threshold_r);
          ADDR_SEARCH_LENGTH: read_value = 32'(search_length_r);
          ADDR_IRQ_STATUS: read_value = 32'(irq_status_r);
          ADDR_IRQ_ENABLE: read_value = 32'(irq_enable_r);
          ADDR_IRQ_COUNT: read_value = 32'(irq_count_r);
          ADDR_IRQ_TIMEOUT: read_value = 32'(irq_timeout_r);
          ADDR_HDR_ERR: begin
            read_value[HDR_ERR_VALID_LSB] = i_status.header_error;
            read_value[HDR_ERR_CHANNEL_LSB+:CHAN_W] = i_status.header_error_channel;
            read_value[HDR_ERR_INDEX_LSB+:RING_INDEX_W] = i_status.header_error_index;
          end
          ADDR_HDR_ERR_SEQ: read_value = i_status.header_error_sequence;
          ADDR_ERASURE_CTRL: begin
            read_value[ERASURE_CTRL_ENABLE_LSB] = erasure_enable_r;
            read_value[ERASURE_CTRL_THRESHOLD_LSB+:ERASURE_CTRL_THRESHOLD_WIDTH] = erasure_threshold_r;
            read_value[ERASURE_CTRL_MAX_LSB+:ERASURE_CTRL_MAX_WIDTH] = erasure_max_r;
          end
          ADDR_CANCEL_STEP: begin
            read_value[CANCEL_STEP_FAST_LSB+:CANCEL_STEP_FAST_WIDTH] = cancel_fast_r;
            read_value[CANCEL_STEP_SLOW_LSB+:CANCEL_STEP_SLOW_WIDTH] = cancel_slow_r;
          end
          ADDR_CANCEL_STATUS: read_value = 32'(cancel_status_r);
          default: read_value = '0;
        endcase
      end
    end
  end

  // An event on the counter being read, in the setup cycle, is not in the
  // sampled value, so it must survive the clear
  always_comb begin
    counter_hit_now = 1'b0;
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (counter_field == 4'(k) && counter_event[k].valid
          && counter_event[k].channel == counter_channel) begin
        counter_hit_now = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      address_ok_r      <= 1'b0;
      write_refused_r   <= 1'b0;
      read_data_r       <= '0;
      counter_pending_r <= 1'b0;
    end else if (setup) begin
      address_ok_r      <= address_ok;
      write_refused_r   <= write_refused;
      read_data_r       <= read_value;
      counter_pending_r <= counter_hit_now && in_counter_block && !i_pwrite;
    end
  end

  assign o_prdata = (o_pready && !i_pwrite && address_ok_r) ? read_data_r : '0;

  // Settings out
  always_comb begin
    o_frontend_cfg.enable = chan_enable_r;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      o_frontend_cfg.antenna_enable[antenna] = chan_enable_r & antenna_enable_r[antenna];
      o_backend_cfg.antenna_enable[antenna]  = chan_enable_r & antenna_enable_r[antenna];
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      o_frontend_cfg.phase_increment[ch] = phase_inc_r[ch];
      o_backend_cfg.ring_base[ch] = ring_base_r[ch];
      o_backend_cfg.ring_log2_slots[ch] = ring_size_r[ch];
      o_backend_cfg.free_index[ch] = ring_free_r[ch];
      o_backend_cfg.cancel_source[ch] = cancel_source_r[ch];
      o_backend_cfg.phase_increment[ch] = phase_inc_r[ch];
    end
    o_backend_cfg.enable = chan_enable_r;
    o_backend_cfg.ramp_delta = ramp_delta_r;
    o_backend_cfg.squelch_open = squelch_open_r;
    o_backend_cfg.squelch_close = squelch_close_r;
    o_backend_cfg.squelch_hang = squelch_hang_r;
    o_backend_cfg.bridge_time = bridge_time_r;
    o_backend_cfg.noise_shift = noise_shift_r;
    o_backend_cfg.sync_threshold = sync_threshold_r;
    o_backend_cfg.search_length = search_length_r;
    o_backend_cfg.erasure_enable = erasure_enable_r;
    o_backend_cfg.erasure_threshold = erasure_threshold_r;
    o_backend_cfg.erasure_max = erasure_max_r;
    o_backend_cfg.dma_enable = dma_enable_r;
    o_backend_cfg.irq_count = irq_count_r;
    o_backend_cfg.irq_timeout = irq_timeout_r;
    o_backend_cfg.header_error_clear = hdr_err_clear;
    o_backend_cfg.ring_reset = ring_reset;
    o_backend_cfg.cancel_enable = cancel_enable_r;
    o_backend_cfg.cancel_fast = cancel_fast_r;
    o_backend_cfg.cancel_slow = cancel_slow_r;
    o_backend_cfg.retune = retune_r;
  end

  // Gated so the output is low from the first cycle of a reset
  assign o_irq = irq_r && i_rst_n;

  // Protection attributes carry no meaning for this block
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

`ifndef SYNTHESIS
  // APB protocol
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_psel && !i_penable |=> i_psel && i_penable)
  else $error("APB setup not followed by access");

  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("APB ready during reset");

  // Ring registers never change while the DMA can use them
  logic dma_enable_prev_r;
  logic [NUM_CHANNELS-1:0][AXI_ADDR_W+RING_LOG2_W-1:0] ring_setting;
  logic [NUM_CHANNELS-1:0][AXI_ADDR_W+RING_LOG2_W-1:0] ring_setting_prev_r;

  always_comb begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ring_setting[ch] = {ring_base_r[ch], ring_size_r[ch]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_enable_prev_r <= 1'b0;
    end else begin
      dma_enable_prev_r <= dma_enable_r;
    end
    ring_setting_prev_r <= ring_setting;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dma_enable_r && dma_enable_prev_r |-> ring_setting == ring_setting_prev_r)
  else $error("ring register changed while the DMA was enabled");

  // Erasure maximum stays in its range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    erasure_max_r != '0 && erasure_max_r <= erasure_count_t'(ERASURE_MAX))
  else $error("erasure maximum out of range");

  // Canceller settings, saturation status and retune pulse per channel
  logic apb_write_done;
  assign apb_write_done = i_psel && i_penable && i_pwrite && o_pready && !o_pslverr;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_backend_cfg.retune))
  else $error("retune pulse on more than one channel");

  // Previous values are kept in registers and only |-> is used. With $past,
  // $stable or |=> inside this loop the simulator flagged channel 1 for an
  // event of channel 0.
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_cancel_checks
    logic            phase_write;
    logic            control_write;
    logic            status_clear;
    logic            saturation;
    logic [CHAN_W:0] control_value;
    logic            phase_write_prev_r;
    logic            control_write_prev_r;
    logic            status_clear_prev_r;
    logic            saturation_prev_r;
    logic            retune_prev_r;
    logic            status_prev_r;
    logic [CHAN_W:0] control_prev_r;

    assign phase_write = apb_write_done && in_phase_block && phase_channel == chan_t'(ch);
    assign control_write = apb_write_done && in_cancel_block && cancel_channel == chan_t'(ch)
        && i_pstrb[0];
    assign status_clear = apb_write_done && i_paddr == ADDR_CANCEL_STATUS && i_pstrb[ch/8]
        && i_pwdata[ch];
    assign saturation = i_events.cancel_saturation.valid
        && i_events.cancel_saturation.channel == chan_t'(ch);
    assign control_value = {cancel_enable_r[ch], cancel_source_r[ch]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        phase_write_prev_r   <= 1'b0;
        control_write_prev_r <= 1'b0;
        status_clear_prev_r  <= 1'b0;
        saturation_prev_r    <= 1'b0;
        retune_prev_r        <= 1'b0;
        status_prev_r        <= 1'b0;
        control_prev_r       <= {CANCEL_CTRL_ENABLE_RESET, CANCEL_CTRL_SOURCE_RESET};
      end else begin
        phase_write_prev_r   <= phase_write;
        control_write_prev_r <= control_write;
        status_clear_prev_r  <= status_clear;
        saturation_prev_r    <= saturation;
        retune_prev_r        <= o_backend_cfg.retune[ch];
        status_prev_r        <= cancel_status_r[ch];
        control_prev_r       <= control_value;
      end
    end

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_write_prev_r |-> o_backend_cfg.retune[ch])
    else $error("no retune pulse on channel %0d after its PHASE_INC write", ch);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_backend_cfg.retune[ch] |-> phase_write_prev_r)
    else $error("retune pulse on channel %0d without a PHASE_INC write", ch);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retune_prev_r |-> !o_backend_cfg.retune[ch])
    else $error("retune pulse on channel %0d longer than one cycle", ch);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      saturation_prev_r |-> cancel_status_r[ch])
    else $error("saturation of channel %0d not recorded", ch);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_prev_r && !status_clear_prev_r |-> cancel_status_r[ch])
    else $error("saturation bit of channel %0d cleared without a W1C write", ch);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !status_prev_r && !saturation_prev_r |-> !cancel_status_r[ch])
    else $error("saturation bit of channel %0d set without a saturation", ch);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !control_write_prev_r |-> control_value == control_prev_r)
    else $error("CANCEL_CTRL of channel %0d changed without a write", ch);
  end

  // Unaligned addresses
  logic unaligned_access;
  assign unaligned_access = i_psel && i_penable && !word_aligned;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) unaligned_access |-> o_pslverr)
  else $error("unaligned address 0x%03h not refused", i_paddr);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    unaligned_access |-> !write_ok && !counter_clear && retune == '0 && ring_reset == '0
        && !hdr_err_clear && saturation_clear == '0)
  else $error("unaligned address 0x%03h reached a register", i_paddr);

  // RING_FREE writes, checked on the register after the write against the
  // completion index of the setup cycle
  logic        free_write;
  logic        free_refused_prev_r;
  logic        free_accepted_prev_r;
  chan_t       free_channel_prev_r;
  ring_index_t free_before_r;
  ring_index_t done_setup_r;
  ring_index_t done_prev_r;
  ring_index_t free_after;

  assign free_write = i_psel && i_penable && i_pwrite && o_pready && word_aligned && in_ring_block
      && ring_field == 3'd2;
  assign free_after = ring_free_r[free_channel_prev_r] - done_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_refused_prev_r  <= 1'b0;
      free_accepted_prev_r <= 1'b0;
      free_channel_prev_r  <= '0;
      free_before_r        <= RING_FREE_INDEX_RESET;
      done_setup_r         <= RING_DONE_INDEX_RESET;
      done_prev_r          <= RING_DONE_INDEX_RESET;
    end else begin
      if (setup) begin
        done_setup_r <= i_status.done_index[ring_channel];
      end
      free_refused_prev_r  <= free_write && o_pslverr;
      free_accepted_prev_r <= free_write && !o_pslverr;
      free_channel_prev_r  <= ring_channel;
      free_before_r        <= ring_free_r[ring_channel];
      done_prev_r          <= done_setup_r;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_refused_prev_r |-> ring_free_r[free_channel_prev_r] == free_before_r)
  else $error("refused RING_FREE write changed channel %0d", free_channel_prev_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_accepted_prev_r |-> free_after == '0 || free_after >= ring_index_t'(HALF_RING_SPAN))
  else $error("RING_FREE of channel %0d passed RING_DONE", free_channel_prev_r);
`endif

endmodule
