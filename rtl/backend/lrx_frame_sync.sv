// Frame sync: finds sync words in every channel's decisions, checks each
// candidate's header when it is complete and streams the locked frame's
// payload bits to the payload unit. Candidates wait in a 4-deep queue per
// channel and are checked in order by the decision that completes their
// header, which finds its candidate by the due count as it enters, so the
// header decision runs beside the correlator and never stalls the input.
// Payload symbols are corrected against the frame frequency one by one, which
// undoes a branch move of the detector's estimate. All control state is read
// and written in the control stage, and a station time ring gives each record
// its time stamp. The interference canceller's reference flag of every
// decision is read as the decision enters and counted in the control stage,
// and a victim's time stamp is read the canceller's delay earlier.

module lrx_frame_sync
  import lrx_pkg::*;
  import lrx_tables_pkg::GRAY_TO_SECTOR;
  import lrx_tables_pkg::SECTOR_TO_GRAY;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  chan_mask_t                      i_enable,
    input  logic         [  SYNC_MAG_W-1:0] i_sync_threshold,
    input  logic         [SEARCH_LEN_W-1:0] i_search_length,
    input  logic                            i_valid,
    input  decision_t                       i_decision,
    output logic                            o_ready,
    input  logic                            i_mf_valid,
    input  period_t                         i_mf_period,
    input  logic         [      TIME_W-1:0] i_station_time,
    input  chan_mask_t                      i_victim,
    output chan_t                           o_reference_channel,
    output period_t                         o_reference_period,
    input  logic                            i_reference,
    output logic                            o_valid,
    output frame_token_t                    o_token,
    input  logic                            i_ready,
    output chan_mask_t                      o_frame_open,
    output chan_mask_t                      o_frame_active,
    output chan_mask_t                      o_header_due,
    output chan_event_t                     o_release,
    output chan_event_t                     o_sync_lock,
    output chan_event_t                     o_crc_failure,
    output chan_event_t                     o_candidate_overflow,
    output chan_event_t                     o_aborted_frame
);

  localparam int HEADER_SYMBOLS = (HEADER_BITS + 2) / 3;
  localparam int FINE_PHASE_W = 10;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int INDEX_W = 4;
  localparam int CHECK_STAGES = 7;
  localparam int PAYLOAD_BITS_W = 15;
  localparam int CODED_W = PAYLOAD_BITS_W - 3;
  localparam int CODEWORDS_W = 4;
  localparam int RING_DEPTH = 2 ** PERIOD_W;
  localparam int OUTPUT_DEPTH = 4;
  localparam int OUTPUT_PTR_W = $clog2(OUTPUT_DEPTH);
  localparam int OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int STAMP_MAX_AGE = 200;
  localparam int REFERENCE_STAGES = CHECK_STAGES - 1;
  localparam int RUN_W = $clog2(SYNC_LEN + 1);
  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(SYNC_LEN);
  localparam logic [SEARCH_LEN_W-1:0] SEARCH_MAX = '1;
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);
  localparam angle_t HALF_SECTOR = angle_t'(4096);
  localparam reliability_t RELIABLE = reliability_t'(REL_MAX);

  typedef enum logic [1:0] {
    MODE_IDLE   = 2'd0,
    MODE_SEARCH = 2'd1,
    MODE_OPEN   = 2'd2
  } mode_e;

  typedef struct packed {
    logic [INDEX_W-1:0] due;
    period_t            period;
    angle_t             frequency;
    logic               strong_sync;
    timing_t            timing;
    weights_t           weights;
    logic               referenced;
  } candidate_t;

  typedef power_t [NUM_ANTENNAS-1:0] antenna_power_t;

  logic hold;
  logic output_busy;
  logic abort_insert;

  // Input register
  logic in_valid_r;
  decision_t in_decision_r;

  // Reference flags, read for the input register's decision and carried to
  // the control stage
  logic reference_advance_r;
  logic reference_held_r;
  logic reference_in;
  logic [REFERENCE_STAGES-1:0] reference_r;

  // Header lookup in the input stage
  chan_t lookup_channel;
  logic [INDEX_W-1:0] header_index;
  logic [HEADER_SYMBOLS-1:0][FINE_PHASE_W-1:0] header_phases;
  logic [QUEUE_DEPTH-1:0] lookup_match;
  angle_t lookup_frequency;

  // Correlator output
  logic check_valid;
  decision_t check_decision;
  logic check_candidate;
  logic check_strong_sync;
  angle_t check_frequency;
  logic [INDEX_W-1:0] check_index;
  logic check_filled;
  logic header_pass;
  logic header_corrected;
  logic [LENGTH_W-1:0] header_length;
  logic [TYPE_W-1:0] header_type;
  logic [SEQ_W-1:0] header_sequence;
  logic [1:0] first_bits;
  reliability_t [1:0] first_reliability;

  // Control stage registers
  logic control_valid_r;
  // The differential phase is used up by the correlator
  /* verilator lint_off UNUSEDSIGNAL */
  decision_t decision_r;
  logic header_filled_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic candidate_r;
  logic strong_sync_r;
  angle_t frame_frequency_r;
  logic [INDEX_W-1:0] symbol_index_r;
  logic header_pass_r;
  logic header_corrected_r;
  logic header_accept;
  logic [LENGTH_W-1:0] header_length_r;
  logic [TYPE_W-1:0] header_type_r;
  logic [SEQ_W-1:0] header_sequence_r;
  logic [1:0] first_bits_r;
  reliability_t [1:0] first_reliability_r;
  chan_t channel;
  logic active;

  // Per-channel state
  mode_e mode_r[NUM_CHANNELS];
  logic [SEARCH_LEN_W-1:0] search_count_r[NUM_CHANNELS];
  chan_mask_t release_pending_r;
  // The powers sit in an array of their own to keep each queue array under
  // the 4,096 bits that synthesis turns into registers
  candidate_t queue_r[NUM_CHANNELS][QUEUE_DEPTH];
  antenna_power_t queue_power_r[NUM_CHANNELS][QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] head_r[NUM_CHANNELS];
  logic [QUEUE_COUNT_W-1:0] count_r[NUM_CHANNELS];
  angle_t frame_reference_r[NUM_CHANNELS];
  logic [PAYLOAD_BITS_W-1:0] remaining_r[NUM_CHANNELS];
  chan_mask_t abort_pending_r;
  chan_mask_t header_due_r;
  logic [RUN_W-1:0] reference_run_r[NUM_CHANNELS];

  // Control stage
  mode_e mode;
  candidate_t head;
  antenna_power_t head_power;
  logic [INDEX_W-1:0] second_due;
  logic [INDEX_W-1:0] head_ahead;
  logic [INDEX_W-1:0] second_ahead;
  logic header_soon;
  logic header_due_nxt;
  logic [SEARCH_LEN_W-1:0] search_step;
  logic [INDEX_W-1:0] index_nxt;
  logic due;
  logic [CODEWORDS_W-1:0] codewords;
  logic [CODED_W-1:0] coded_bytes;
  logic [PAYLOAD_BITS_W-1:0] remaining_after_lock;
  logic lock;
  logic check_fail;
  logic [QUEUE_COUNT_W-1:0] count_after_check;
  logic push_wanted;
  logic overflow;
  logic push;
  logic [QUEUE_PTR_W-1:0] tail;
  logic referenced;
  logic [RUN_W-1:0] reference_run_nxt;
  logic sync_referenced;
  logic payload;
  // Only the sector bits of the difference are used
  /* verilator lint_off UNUSEDSIGNAL */
  angle_t symbol_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] symbol_sectors;
  logic [2:0] payload_symbol;
  logic [2:0] weak_bit;
  reliability_t [2:0] payload_reliability;
  logic [1:0] pad_bits;
  logic frame_end;
  logic abort_on_start;
  mode_e mode_nxt;
  logic [SEARCH_LEN_W-1:0] search_nxt;
  logic [QUEUE_COUNT_W-1:0] count_nxt;
  logic expire;
  logic release_now;
  frame_token_t token_first;
  logic token_first_valid;
  frame_token_t token_second;
  logic token_second_valid;

  // Abort insertion for disabled channels
  chan_t abort_channel;

  // Output
  frame_token_t output_queue_r[OUTPUT_DEPTH];
  logic [OUTPUT_COUNT_W-1:0] output_count_r;
  logic [OUTPUT_PTR_W-1:0] output_read_r;
  logic [OUTPUT_PTR_W-1:0] output_write_r;
  logic [OUTPUT_PTR_W-1:0] stamp_slot_r;
  logic output_pop;
  logic push_abort;
  logic push_first;
  logic push_second;
  frame_token_t first_token;
  frame_token_t abort_token;

  // Station-time ring
  logic ring_read;
  period_t stamp_period;
  period_t ring_address;
  logic ring_capture;
  logic ring_written_r;
  period_t ring_last_period_r;
  logic ring_pending_r;
  period_t ring_pending_period_r;
  logic [TIME_W-1:0] ring_pending_time_r;
  logic [TIME_W-1:0] ring_rdata;
  logic stamp_fresh_r;

  // Handshake
  assign output_busy = output_count_r > OUTPUT_COUNT_W'(OUTPUT_DEPTH - 2);
  assign abort_insert = |abort_pending_r && !output_busy;
  assign hold = output_busy || abort_insert;
  assign o_ready = !hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (!hold) begin
      in_valid_r <= i_valid && i_enable[i_decision.channel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold && i_valid) begin
      in_decision_r <= i_decision;
    end
  end

  // The canceller answers a read one cycle later. The flag of the decision
  // that left the input register arrives in the next cycle, and it is kept
  // while the pipeline holds that decision in the first correlator stage.
  assign o_reference_channel = in_decision_r.channel;
  assign o_reference_period  = in_decision_r.period - period_t'(SYNC_LEN);
  assign reference_in        = reference_advance_r ? i_reference : reference_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reference_advance_r <= 1'b0;
    end else begin
      reference_advance_r <= !hold;
    end
  end

  always_ff @(posedge i_clk) begin
    reference_held_r <= reference_in;
    if (!hold) begin
      reference_r <= {reference_r[REFERENCE_STAGES-2:0], reference_in};
    end
  end

  lrx_frame_sync_correlator #(
      .HEADER_SYMBOLS(HEADER_SYMBOLS),
      .INDEX_W       (INDEX_W),
      .FINE_PHASE_W  (FINE_PHASE_W)
  ) u_correlator (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hold           (hold),
      .i_enable         (i_enable),
      .i_threshold      (i_sync_threshold),
      .i_valid          (in_valid_r),
      .i_decision       (in_decision_r),
      .o_header_index   (header_index),
      .o_header_phases  (header_phases),
      .o_valid          (check_valid),
      .o_decision       (check_decision),
      .o_candidate      (check_candidate),
      .o_strong_sync    (check_strong_sync),
      .o_frame_frequency(check_frequency),
      .o_index          (check_index),
      .o_header_filled  (check_filled)
  );

  // The candidate that this decision checks, if it is due, is the queued entry
  // whose due count is the decision's symbol count. It was queued at least 14
  // decisions earlier, so it is in the queue by now, and the other entries are
  // due on other counts. Entries that the decisions ahead pop or clear do not
  // matter, because the control stage uses the result only if the decision is
  // still due there.
  assign lookup_channel = in_decision_r.channel;

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : gen_lookup
    logic [QUEUE_PTR_W-1:0] offset;
    assign offset = QUEUE_PTR_W'(slot) - head_r[lookup_channel];
    assign lookup_match[slot] = QUEUE_COUNT_W'(offset) < count_r[lookup_channel] &&
        queue_r[lookup_channel][slot].due == header_index;
  end

  always_comb begin
    lookup_frequency = '0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      lookup_frequency = lookup_frequency |
          (queue_r[lookup_channel][slot].frequency & {ANGLE_W{lookup_match[slot]}});
    end
  end

  lrx_frame_sync_header #(
      .SYMBOLS     (HEADER_SYMBOLS),
      .FINE_PHASE_W(FINE_PHASE_W)
  ) u_header (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_hold             (hold),
      .i_valid            (in_valid_r),
      .i_phases           (header_phases),
      .i_frequency        (lookup_frequency),
      .o_pass             (header_pass),
      .o_corrected        (header_corrected),
      .o_length           (header_length),
      .o_frame_type       (header_type),
      .o_frame_sequence   (header_sequence),
      .o_first_bits       (first_bits),
      .o_first_reliability(first_reliability)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      control_valid_r <= 1'b0;
    end else if (!hold) begin
      control_valid_r <= check_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      decision_r          <= check_decision;
      candidate_r         <= check_candidate;
      strong_sync_r       <= check_strong_sync;
      frame_frequency_r   <= check_frequency;
      symbol_index_r      <= check_index;
      header_filled_r     <= check_filled;
      header_pass_r       <= header_pass;
      header_corrected_r  <= header_corrected;
      header_length_r     <= header_length;
      header_type_r       <= header_type;
      header_sequence_r   <= header_sequence;
      first_bits_r        <= first_bits;
      first_reliability_r <= first_reliability;
    end
  end

  // Control stage
  assign channel = decision_r.channel;
  assign active = control_valid_r && !hold && i_enable[channel];
  assign mode = mode_r[channel];
  assign head = queue_r[channel][head_r[channel]];
  assign head_power = queue_power_r[channel][head_r[channel]];
  assign index_nxt = symbol_index_r;
  assign search_step = (search_count_r[channel] == SEARCH_MAX) ? SEARCH_MAX :
      search_count_r[channel] + 1'b1;

  assign due = mode == MODE_SEARCH && !decision_r.burst_start && count_r[channel] != '0 &&
      head.due == index_nxt;
  // A second choice counts only for a candidate with a strong correlation
  assign header_accept = header_pass_r && (!header_corrected_r || head.strong_sync);
  assign lock = due && header_accept;
  assign check_fail = due && !header_accept;

  // Payload bits after the lock decision's two: 8 * (L + 6 * w) - 2, with w
  // the number of multiples of 249 below the length
  always_comb begin
    codewords = '0;
    for (int index = 0; index < MAX_CODEWORDS; index++) begin
      if (header_length_r > LENGTH_W'(RS_K * index)) begin
        codewords = codewords + 1'b1;
      end
    end
  end

  assign coded_bytes = CODED_W'(header_length_r) + CODED_W'(codewords) * CODED_W'(RS_PARITY);
  assign remaining_after_lock = {coded_bytes, 3'b000} - PAYLOAD_BITS_W'(2);

  // Run of referenced decisions, so a candidate is referenced when its 16
  // sync symbols all were
  assign referenced = reference_r[REFERENCE_STAGES-1];
  assign reference_run_nxt = !referenced ? '0 :
      (reference_run_r[channel] == RUN_FULL) ? RUN_FULL : reference_run_r[channel] + 1'b1;
  assign sync_referenced = reference_run_nxt == RUN_FULL;

  assign count_after_check = count_r[channel] - QUEUE_COUNT_W'(due);
  assign push_wanted = mode == MODE_SEARCH && !decision_r.burst_start && !lock && candidate_r &&
      search_step <= i_search_length;
  assign overflow = push_wanted && count_after_check == QUEUE_FULL;
  assign push = push_wanted && !overflow;
  assign tail = head_r[channel] + QUEUE_PTR_W'(count_r[channel]);

  // Payload of the open frame, each symbol corrected by its own sector error
  // against the frame frequency
  assign symbol_offset = frame_reference_r[channel] - decision_r.frequency;
  assign symbol_sectors = symbol_offset[ANGLE_W-1-:3];

  lrx_frame_sync_remap u_payload_remap (
      .i_bits   (decision_r.bits),
      .i_sectors(symbol_sectors),
      .i_up     (decision_r.margin_up),
      .o_bits   (payload_symbol),
      .o_weak   (weak_bit)
  );

  // A move by whole sectors keeps the side of the nearer edge, so the
  // decision's margin goes to the weak bit of the final sector
  for (genvar place = 0; place < 3; place++) begin : gen_payload_reliability
    assign payload_reliability[place] = weak_bit[place] ? decision_r.margin : RELIABLE;
  end

  assign pad_bits = 2'd3 - remaining_r[channel][1:0];
  assign payload = mode == MODE_OPEN && !decision_r.burst_start;
  assign frame_end = payload && remaining_r[channel] <= PAYLOAD_BITS_W'(3);
  assign abort_on_start = mode == MODE_OPEN && decision_r.burst_start;

  // Next mode and search
  always_comb begin
    mode_nxt   = mode;
    search_nxt = search_count_r[channel];
    count_nxt  = count_after_check + QUEUE_COUNT_W'(push);
    if (decision_r.burst_start) begin
      mode_nxt   = MODE_SEARCH;
      search_nxt = '0;
      count_nxt  = '0;
    end else if (lock) begin
      mode_nxt  = MODE_OPEN;
      count_nxt = '0;
    end else if (frame_end) begin
      mode_nxt   = MODE_SEARCH;
      search_nxt = '0;
    end else if (mode == MODE_SEARCH) begin
      search_nxt = search_step;
    end
    expire = mode_nxt == MODE_SEARCH && search_nxt >= i_search_length && count_nxt == '0;
    if (expire) begin
      mode_nxt = MODE_IDLE;
    end
  end

  assign release_now = frame_end ||
      (expire && (decision_r.burst_start || release_pending_r[channel]));

  // Header check due on the channel's next two decisions
  // We compare both entries that can be the head after this decision, so the
  // check only selects between them. An entry pushed into an empty queue is
  // due 14 decisions on and never counts.
  assign second_due = queue_r[channel][head_r[channel]+1'b1].due;
  assign head_ahead = head.due - index_nxt;
  assign second_ahead = second_due - index_nxt;
  assign header_soon = due ? (second_ahead == INDEX_W'(1) || second_ahead == INDEX_W'(2))
                           : (head_ahead == INDEX_W'(1) || head_ahead == INDEX_W'(2));
  assign header_due_nxt = mode_nxt == MODE_SEARCH && count_nxt != '0 && count_after_check != '0 &&
      header_soon;

  // Tokens of this decision
  always_comb begin
    token_first = '0;
    token_first.channel = channel;
    token_first_valid = 1'b0;
    token_second = '0;
    token_second.channel = channel;
    token_second_valid = 1'b0;
    if (abort_on_start) begin
      token_first.kind  = FRAME_ABORT;
      token_first_valid = 1'b1;
    end else if (lock) begin
      token_first.kind                   = FRAME_OPEN;
      token_first.header.length          = header_length_r;
      token_first.header.frame_type      = header_type_r;
      token_first.header.frame_sequence  = header_sequence_r;
      token_first.header.timing          = head.timing;
      token_first.header.frequency       = head.frequency;
      token_first.header.power           = head_power;
      token_first.header.weights         = head.weights;
      token_first.header.sync_referenced = head.referenced;
      token_first_valid                  = 1'b1;
      token_second.kind                  = FRAME_BITS;
      token_second.bit_count             = 2'd2;
      token_second.bits                  = {1'b0, first_bits_r};
      token_second.reliability           = {reliability_t'(0), first_reliability_r};
      token_second_valid                 = 1'b1;
    end else if (payload) begin
      token_first.kind  = FRAME_BITS;
      token_first_valid = 1'b1;
      if (frame_end) begin
        token_first.bit_count = remaining_r[channel][1:0];
        token_first.bits = payload_symbol >> pad_bits;
        token_first.reliability = payload_reliability >> (REL_W * int'(pad_bits));
        token_first.last = 1'b1;
      end else begin
        token_first.bit_count = 2'd3;
        token_first.bits = payload_symbol;
        token_first.reliability = payload_reliability;
      end
    end
  end

  // Per-channel state updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        mode_r[index]          <= MODE_IDLE;
        search_count_r[index]  <= '0;
        head_r[index]          <= '0;
        count_r[index]         <= '0;
        reference_run_r[index] <= '0;
      end
      release_pending_r <= '0;
      abort_pending_r   <= '0;
      header_due_r      <= '0;
    end else begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        if (!i_enable[index]) begin
          mode_r[index]            <= MODE_IDLE;
          search_count_r[index]    <= '0;
          head_r[index]            <= '0;
          count_r[index]           <= '0;
          release_pending_r[index] <= 1'b0;
          header_due_r[index]      <= 1'b0;
          reference_run_r[index]   <= '0;
          if (mode_r[index] == MODE_OPEN) begin
            abort_pending_r[index] <= 1'b1;
          end
        end else if (active && channel == chan_t'(index)) begin
          mode_r[index]          <= mode_nxt;
          search_count_r[index]  <= search_nxt;
          head_r[index]          <= head_r[index] + QUEUE_PTR_W'(due);
          count_r[index]         <= count_nxt;
          header_due_r[index]    <= header_due_nxt;
          reference_run_r[index] <= reference_run_nxt;
          if (decision_r.burst_start) begin
            release_pending_r[index] <= !expire;
          end else if (release_now) begin
            release_pending_r[index] <= 1'b0;
          end
        end
      end
      if (abort_insert) begin
        abort_pending_r[abort_channel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (active) begin
      if (push) begin
        queue_r[channel][tail].due    <= index_nxt + INDEX_W'(HEADER_SYMBOLS);
        queue_r[channel][tail].period <= decision_r.period;
        queue_r[channel][tail].timing <= decision_r.timing;
        queue_power_r[channel][tail]  <= decision_r.power;
        queue_r[channel][tail].weights <= decision_r.weights;

        queue_r[channel][tail].frequency <= frame_frequency_r;
        queue_r[channel][tail].strong_sync <= strong_sync_r;
        queue_r[channel][tail].referenced <= sync_referenced;
      end
      if (lock) begin
        frame_reference_r[channel] <= head.frequency + HALF_SECTOR;
        remaining_r[channel]       <= remaining_after_lock;
      end else if (payload) begin
        remaining_r[channel] <= remaining_r[channel] - PAYLOAD_BITS_W'(3);
      end
    end
  end

  always_comb begin
    abort_channel = '0;
    for (int index = NUM_CHANNELS - 1; index >= 0; index--) begin
      if (abort_pending_r[index]) begin
        abort_channel = chan_t'(index);
      end
    end
  end

  // Output queue: a decision pushes up to two tokens, so the pipeline holds
  // while fewer than two slots are free. The hold comes from registers only.
  assign output_pop  = output_count_r != '0 && i_ready;
  assign push_abort  = abort_insert;
  assign push_first  = !abort_insert && active && token_first_valid;
  assign push_second = !abort_insert && active && token_second_valid;
  assign first_token = push_abort ? abort_token : token_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      output_count_r <= '0;
      output_read_r  <= '0;
      output_write_r <= '0;
    end else begin
      output_count_r <= output_count_r + OUTPUT_COUNT_W'(push_abort || push_first) +
          OUTPUT_COUNT_W'(push_second) - OUTPUT_COUNT_W'(output_pop);
      output_read_r <= output_read_r + OUTPUT_PTR_W'(output_pop);
      output_write_r <= output_write_r + OUTPUT_PTR_W'(push_abort || push_first) +
          OUTPUT_PTR_W'(push_second);
    end
  end

  // The time stamp is copied into the queued token the cycle after the read,
  // so the token does not depend on the macro holding its read data.
  always_ff @(posedge i_clk) begin
    if (stamp_fresh_r) begin
      output_queue_r[stamp_slot_r].header.time_stamp <= ring_rdata;
    end
    if (push_abort || push_first) begin
      output_queue_r[output_write_r] <= first_token;
    end
    if (push_second) begin
      output_queue_r[output_write_r+1'b1] <= token_second;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ring_read) begin
      stamp_slot_r <= output_write_r;
    end
  end

  always_comb begin
    abort_token = '0;
    abort_token.kind = FRAME_ABORT;
    abort_token.channel = abort_channel;
    o_token = output_queue_r[output_read_r];
    if (stamp_fresh_r && stamp_slot_r == output_read_r) begin
      o_token.header.time_stamp = ring_rdata;
    end
  end

  assign o_valid = output_count_r != '0;

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_release            <= '0;
      o_sync_lock          <= '0;
      o_crc_failure        <= '0;
      o_candidate_overflow <= '0;
      o_aborted_frame      <= '0;
    end else begin
      o_release            <= '{valid: active && release_now, channel: channel};
      o_sync_lock          <= '{valid: active && lock, channel: channel};
      o_crc_failure        <= '{valid: active && check_fail, channel: channel};
      o_candidate_overflow <= '{valid: active && overflow, channel: channel};
      if (abort_insert) begin
        o_aborted_frame <= '{valid: 1'b1, channel: abort_channel};
      end else begin
        o_aborted_frame <= '{valid: active && abort_on_start, channel: channel};
      end
    end
  end

  for (genvar index = 0; index < NUM_CHANNELS; index++) begin : gen_frame_open
    assign o_frame_open[index]   = mode_r[index] == MODE_OPEN;
    assign o_frame_active[index] = mode_r[index] != MODE_IDLE;
  end

  assign o_header_due = header_due_r;

  // Station-time ring: writes wait while the port serves a lock. A victim's
  // samples reach the matched filter the canceller's delay late, so its
  // stamp is read that many periods earlier.
  assign ring_read = active && lock;
  assign stamp_period = i_victim[channel] ? head.period - period_t'(CANCEL_DELAY) : head.period;
  assign ring_address = ring_read ? stamp_period : ring_pending_period_r;
  assign ring_capture = i_mf_valid && (!ring_written_r || i_mf_period != ring_last_period_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_written_r <= 1'b0;
      ring_pending_r <= 1'b0;
      stamp_fresh_r  <= 1'b0;
    end else begin
      stamp_fresh_r <= ring_read;
      if (ring_capture) begin
        ring_written_r <= 1'b1;
      end
      ring_pending_r <= ring_capture || (ring_pending_r && ring_read);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ring_capture) begin
      ring_last_period_r    <= i_mf_period;
      ring_pending_period_r <= i_mf_period;
      ring_pending_time_r   <= i_station_time;
    end
  end

  lrx_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(TIME_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_en   (ring_read || ring_pending_r),
      .i_we   (!ring_read),
      .i_addr (ring_address),
      .i_wdata(ring_pending_time_r),
      .o_rdata(ring_rdata)
  );

`ifndef SYNTHESIS
  handshake_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_valid
  ) && !$isunknown(
      o_ready
  ))
  else $error("lrx_frame_sync: handshake unknown");

  output_queue_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   output_count_r <= OUTPUT_COUNT_W'(OUTPUT_DEPTH))
  else $error("lrx_frame_sync: output queue overflow");

  token_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_token
  ))
  else $error("lrx_frame_sync: token changed while stalled");

  bits_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_token.kind == FRAME_BITS |-> o_token.bit_count != 2'd0)
  else $error("lrx_frame_sync: bits token without bits");

  // Reliabilities of the bits a token carries, zero beyond them, and at
  // most one weak bit a symbol
  logic [2:0] used_bits;
  logic [2:0] weak_bits;

  always_comb begin
    for (int place = 0; place < 3; place++) begin
      used_bits[place] = o_token.kind == FRAME_BITS && place < int'(o_token.bit_count);
      weak_bits[place] = used_bits[place] && o_token.reliability[place] != RELIABLE;
    end
  end

  for (genvar place = 0; place < 3; place++) begin : gen_token_checks
    unused_reliability_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_valid && !used_bits[place] |-> o_token.reliability[place] == '0)
    else $error("lrx_frame_sync: reliability on bit %0d, which the token does not carry", place);
  end

  one_weak_bit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot0(weak_bits))
  else $error("lrx_frame_sync: more than one weak bit in a token");

  // A payload symbol's weak bit is the one that changes towards the side of
  // its nearer edge, and it carries the decision's margin
  payload_weak_bit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active && payload |-> $onehot(
      weak_bit
  ) && (SECTOR_TO_GRAY[GRAY_TO_SECTOR[payload_symbol]+(decision_r.margin_up?3'd1 : 3'd7)] ^
        payload_symbol) == weak_bit)
  else $error("lrx_frame_sync: weak bit of a payload symbol not at its nearer edge");

  ring_write_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(ring_capture && ring_pending_r && ring_read))
  else $error("lrx_frame_sync: station time write lost");

  stamp_age_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ring_read |-> PERIOD_W'(ring_last_period_r - stamp_period) <
                   PERIOD_W'(STAMP_MAX_AGE))
  else $error("lrx_frame_sync: time stamp entry too old");

  stamp_period_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ring_read |-> PERIOD_W'(head.period - ring_address) ==
                   (i_victim[channel] ? PERIOD_W'(CANCEL_DELAY) : '0))
  else $error("lrx_frame_sync: time stamp of channel %0d read at the wrong period", channel);

  for (genvar index = 0; index < NUM_CHANNELS; index++) begin : gen_queue_checks
    queue_count_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[index] <= QUEUE_FULL)
    else $error("lrx_frame_sync: candidate queue count above its depth");
  end

  // Weights of each channel's latest burst start
  weights_t   burst_weights_r[NUM_CHANNELS];
  chan_mask_t burst_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_seen_r <= '0;
    end else begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        if (!i_enable[index]) begin
          burst_seen_r[index] <= 1'b0;
        end else if (!hold && in_valid_r && in_decision_r.burst_start &&
                     in_decision_r.channel == chan_t'(index)) begin
          burst_seen_r[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold && in_valid_r && in_decision_r.burst_start) begin
      burst_weights_r[in_decision_r.channel] <= in_decision_r.weights;
    end
  end

  weights_fixed_in_burst_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid_r && !in_decision_r.burst_start &&
                   burst_seen_r[in_decision_r.channel] |->
                   in_decision_r.weights == burst_weights_r[in_decision_r.channel])
  else $error("lrx_frame_sync: weights changed inside a burst");

  header_weights_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_token.kind == FRAME_OPEN |-> o_token.header.weights.mask != '0)
  else $error("lrx_frame_sync: frame opened with no antenna in its mask");

  // The header was decided with the frequency of the entry that the control
  // stage pops, on phases written since the burst start
  logic [QUEUE_DEPTH-1:0] lookup_match_r[CHECK_STAGES];

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      lookup_match_r[0] <= lookup_match;
      for (int stage = 1; stage < CHECK_STAGES; stage++) begin
        lookup_match_r[stage] <= lookup_match_r[stage-1];
      end
    end
  end

  check_entry_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active && due |-> lookup_match_r[CHECK_STAGES-1] ==
                   QUEUE_DEPTH'(1) << head_r[channel])
  else $error("lrx_frame_sync: the header was decided against another entry");

  check_filled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active && due |-> header_filled_r)
  else $error("lrx_frame_sync: a header was checked before its phases were written");

  lookup_unique_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> $onehot0(lookup_match))
  else $error("lrx_frame_sync: two queued candidates are due on the same count");

  // The burst detector sees a check coming before the decision that makes it
  for (genvar index = 0; index < NUM_CHANNELS; index++) begin : gen_header_due_checks
    header_due_queued_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     header_due_r[index] |-> mode_r[index] == MODE_SEARCH && count_r[index] != '0)
    else $error("lrx_frame_sync: header due on channel %0d with no queued candidate", index);
  end

  check_announced_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active && due |-> header_due_r[channel])
  else $error("lrx_frame_sync: channel %0d checked a header that was not announced", channel);

  head_not_late_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active && mode == MODE_SEARCH && !decision_r.burst_start &&
                   count_r[channel] != '0 |->
                   INDEX_W'(head.due - index_nxt) <= INDEX_W'(HEADER_SYMBOLS))
  else $error("lrx_frame_sync: a queued candidate was passed over");

  // Input hold bound (Design specification, section Detector, Timing). In
  // one hold the queue must lose OUTPUT_DEPTH - 2 tokens and one more for
  // each channel's abort, and every other cycle of the hold is one in which
  // the output waits. The payload unit takes a token at least every third
  // cycle, so a hold lasts at most HOLD_BOUND = 54 cycles.
  localparam int HOLD_STEPS = OUTPUT_DEPTH - 2 + NUM_CHANNELS;
  localparam int PAYLOAD_PACE = 3;
  localparam int HOLD_BOUND = PAYLOAD_PACE * HOLD_STEPS;

  logic output_waits;
  logic paced;
  int unsigned held_r;
  int unsigned waited_r;
  int unsigned wait_run_r;
  logic paced_r;

  assign output_waits = o_valid && !i_ready;
  assign paced = (o_ready || paced_r) && !(output_waits && wait_run_r >= PAYLOAD_PACE - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= 0;
      waited_r   <= 0;
      wait_run_r <= 0;
      paced_r    <= 1'b1;
    end else begin
      held_r     <= o_ready ? 0 : held_r + 1;
      waited_r   <= o_ready ? 0 : waited_r + int'(output_waits);
      wait_run_r <= output_waits ? wait_run_r + 1 : 0;
      paced_r    <= o_ready || paced;
    end
  end

  hold_steps_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_ready |-> held_r + 1 - waited_r - int'(output_waits) <= HOLD_STEPS)
  else
    $error(
        "lrx_frame_sync: input held for %0d cycles, of which the output waited %0d",
        held_r + 1,
        waited_r + int'(output_waits)
    );

  hold_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_ready && paced |-> held_r + 1 <= HOLD_BOUND)
  else
    $error(
        "lrx_frame_sync: input held for %0d cycles with the output taken every third cycle",
        held_r + 1
    );

  // Strengthening of the proof of hold_steps_a. A channel has an abort
  // pending or a frame open, never both. Within a hold, every cycle without
  // an output wait takes one from the tokens still to leave (the queue, the
  // pending aborts and an abort for each open frame), except a push into an
  // empty queue, which fills one of the two slots below the hold limit.
  int backlog;

  assign backlog = int'(held_r - waited_r) + int'(output_count_r) + $countones(
      abort_pending_r
  ) + $countones(
      o_frame_open
  ) + (output_count_r < OUTPUT_COUNT_W'(2) ? 2 - int'(output_count_r) : 0);

  abort_or_open_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (abort_pending_r & o_frame_open) == '0)
  else $error("lrx_frame_sync: a channel with an abort pending and a frame open");

  hold_backlog_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready |-> backlog <= HOLD_STEPS + 2)
  else $error("lrx_frame_sync: a hold gained backlog, %0d", backlog);

  // Reference run against the flags of each channel's last 16 decisions
  // since its enable
  logic [SYNC_LEN-1:0] flags_r     [NUM_CHANNELS];
  logic [   RUN_W-1:0] flags_seen_r[NUM_CHANNELS];
  logic [SYNC_LEN-1:0] flags_nxt;
  logic                window_full;

  assign flags_nxt   = {flags_r[channel][SYNC_LEN-2:0], referenced};
  assign window_full = flags_seen_r[channel] >= RUN_W'(SYNC_LEN - 1) && &flags_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        flags_seen_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        if (!i_enable[index]) begin
          flags_seen_r[index] <= '0;
        end else if (active && channel == chan_t'(index)) begin
          flags_r[index] <= flags_nxt;
          if (flags_seen_r[index] != RUN_FULL) begin
            flags_seen_r[index] <= flags_seen_r[index] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar index = 0; index < NUM_CHANNELS; index++) begin : gen_reference_checks
    reference_run_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reference_run_r[index] <= RUN_FULL)
    else $error("lrx_frame_sync: reference run of channel %0d above %0d", index, SYNC_LEN);

    // The channel becomes active only through a burst start decision
    frame_active_rises_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !o_frame_active[index] ##1 o_frame_active[index]
                     |-> $past(
        active && decision_r.burst_start && channel == chan_t'(index)
    ))
    else $error("lrx_frame_sync: channel %0d became active without a burst start", index);
  end

  candidate_reference_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active && push |-> sync_referenced == window_full)
  else $error("lrx_frame_sync: candidate referenced other than by its 16 sync symbols");

  open_is_active_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_frame_open & ~o_frame_active) == '0)
  else $error("lrx_frame_sync: a frame open on a channel that is not active");

  // Reference flags of each channel's queued candidates, oldest in bit 0,
  // so that a frame takes the flag of the candidate that locked it and not
  // that of a failed one before it or a later one behind it
  logic [QUEUE_DEPTH-1:0] queued_flags_r[NUM_CHANNELS];
  logic [QUEUE_DEPTH-1:0] queued_flags_nxt;

  always_comb begin
    queued_flags_nxt = queued_flags_r[channel] >> due;
    if (push) begin
      queued_flags_nxt[count_after_check[QUEUE_PTR_W-1:0]] = sync_referenced;
    end
  end

  always_ff @(posedge i_clk) begin
    if (active) begin
      queued_flags_r[channel] <= queued_flags_nxt;
    end
  end

  open_reference_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active && lock |-> token_first.header.sync_referenced == queued_flags_r[channel][0])
  else
    $error(
        "lrx_frame_sync: frame on channel %0d opened with another candidate's reference flag",
        channel
    );
`endif

endmodule
