// Payload unit. Frame tokens of all channels are descrambled and packed into
// bytes, each data byte is written into its channel's current codeword half by
// read-modify-write, and the six syndromes are updated per byte. A finished
// codeword becomes a decoder job, and the drain turns each decoder result into
// record beats for the DMA. Opens and early closes are merged into the same
// record stream so that every channel sees OPEN, its DATA, then CLOSE.

module lrx_payload
  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;
  import lrx_payload_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_frame_valid,
    input  frame_token_t   i_frame,
    output logic           o_frame_ready,
    output logic           o_job_valid,
    output rs_job_t        o_job,
    input  logic           i_job_ready,
    input  logic           i_result_valid,
    input  rs_result_t     i_result,
    output logic           o_result_ready,
    output logic           o_record_valid,
    output record_token_t  o_record,
    input  logic           i_record_ready,
    output chan_event_t    o_overrun,
    output chan_event_t    o_failed_codeword,
    output chan_event_t    o_errata_codeword,
    output chan_event_t    o_conflict,
    input  logic           i_erasure_enable,
    input  reliability_t   i_erasure_threshold,
    input  erasure_count_t i_erasure_max
);

  localparam int OPEN_W = CHAN_W + $bits(frame_header_t);
  localparam int OPEN_COUNT_W = $clog2(NUM_CHANNELS + 1);

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_ACTIVE,
    WRITER_DISCARD
  } writer_state_e;

  typedef struct packed {
    writer_state_e                  state;
    logic [SCRAMBLER_W-1:0]         scrambler;
    logic [PARTIAL_W-1:0]           partial;
    logic [PARTIAL_COUNT_W-1:0]     partial_bits;
    logic [BYTE_INDEX_W-1:0]        byte_index;
    logic [CW_INDEX_W-1:0]          codeword;
    logic [GF_W-1:0]                data_bytes;
    logic [LENGTH_W-1:0]            remaining;
    logic                           half;
    logic [RS_PARITY-1:0][GF_W-1:0] syndrome;
  } writer_channel_t;

  typedef struct packed {
    chan_t         channel;
    frame_header_t header;
  } open_entry_t;

  // Token stage
  logic                                         token_valid_r;
  frame_token_t                                 token_r;
  logic                                         token_go;
  logic                                         token_fire;

  // Per-channel writer state
  writer_channel_t                              channel_r              [NUM_CHANNELS];
  writer_channel_t                              current;
  writer_channel_t                              updated;

  // Writer decisions for the token in the token stage
  logic                                         byte_done;
  gf_t                                          byte_value;
  logic                                         write_byte;
  logic                                         claim;
  logic                                         free_current;
  logic                                         discard_channel;
  logic                                         push_job;
  logic                                         codeword_end;
  rs_job_t                                      job;
  logic                                         push_open;
  logic                                         set_close;
  close_status_e                                close_status;
  logic                                         overrun_event;

  // Byte write stage
  logic                                         write_valid_r;
  logic                                         drain_waited_r;
  logic               [BUFFER_ADDR_W-1:0]       write_address_r;
  logic               [       LANE_W-1:0]       write_lane_r;
  gf_t                                          write_byte_r;
  logic               [       WORD_W-1:0]       merged_word;

  // Codeword halves
  logic               [   HALF_SLOTS-1:0]       half_busy_r;
  logic               [   HALF_SLOTS-1:0]       half_busy_nxt;
  half_info_t         [   HALF_SLOTS-1:0]       half_info_r;
  half_info_t         [   HALF_SLOTS-1:0]       half_info_nxt;
  logic               [       HALVES-1:0]       channel_busy           [NUM_CHANNELS];

  // Per-channel record state
  chan_mask_t                                   record_open_r;
  chan_mask_t                                   record_open_nxt;
  chan_mask_t                                   open_sent_r;
  chan_mask_t                                   open_sent_nxt;
  chan_mask_t                                   close_pending_r;
  chan_mask_t                                   close_pending_nxt;
  close_status_e      [ NUM_CHANNELS-1:0]       close_status_r;
  close_status_e      [ NUM_CHANNELS-1:0]       close_status_nxt;
  logic               [ NUM_CHANNELS-1:0][15:0] corrected_r;
  logic               [ NUM_CHANNELS-1:0][15:0] corrected_nxt;
  logic               [ NUM_CHANNELS-1:0][15:0] failed_r;
  logic               [ NUM_CHANNELS-1:0][15:0] failed_nxt;
  chan_mask_t                                   errata_r;
  chan_mask_t                                   errata_nxt;
  chan_mask_t                                   conflict_r;
  chan_mask_t                                   conflict_nxt;

  // Erasure candidates
  logic                                         erasure_byte_done;
  logic                                         erasure_enable;
  erasure_count_t                               erasure_count;
  erasure_positions_t                           erasure_position;

  // Job queue
  logic                                         queue_full;

  // Open queue
  open_entry_t                                  open_entry;
  open_entry_t                                  open_head;
  logic                                         open_empty;
  logic                                         open_full;
  logic                                         open_pop;
  logic               [ OPEN_COUNT_W-1:0]       open_count;

  // Early closes ready to go
  chan_mask_t                                   close_ready;
  logic                                         close_any;
  chan_t                                        close_channel;

  // Drain
  logic                                         drain_ram_request;
  logic               [BUFFER_ADDR_W-1:0]       drain_ram_address;
  logic                                         drain_ram_grant;
  logic                                         drain_drop;
  chan_t                                        drain_drop_channel;
  logic                                         drain_drop_half;
  logic                                         drain_free;
  chan_t                                        drain_free_channel;
  logic                                         drain_free_half;
  logic                                         drain_account;
  chan_t                                        drain_account_channel;
  logic               [   CW_INDEX_W-1:0]       drain_account_codeword;
  logic                                         drain_account_failed;
  correction_count_t                            drain_account_count;
  logic                                         drain_account_errata;
  logic                                         drain_account_conflict;
  logic                                         drain_token_valid;
  record_token_t                                drain_token;
  logic                                         drain_token_ready;

  // Buffer RAM
  logic                                         ram_enable;
  logic                                         ram_write;
  logic               [BUFFER_ADDR_W-1:0]       ram_address;
  logic               [       WORD_W-1:0]       ram_read_data;

  // Record output
  logic                                         record_valid_r;
  record_token_t                                record_r;
  logic                                         record_load;
  logic                                         load_open;
  logic                                         load_close;
  logic                                         load_drain;
  logic                                         overrun_r;
  chan_t                                        overrun_channel_r;
  logic                                         failed_event_r;
  chan_t                                        failed_channel_r;
  logic                                         errata_event_r;
  logic                                         conflict_event_r;

  // Syndrome step factors alpha^j
  function automatic gf_t syndrome_factor(int term);
    return gf_alpha_power(term);
  endfunction

  // Data bytes of the next codeword
  function automatic logic [GF_W-1:0] codeword_bytes(logic [LENGTH_W-1:0] left);
    return (left > LENGTH_W'(RS_K)) ? GF_W'(RS_K) : GF_W'(left);
  endfunction

  // Token stage
  assign token_fire = token_valid_r && token_go;
  assign o_frame_ready = !token_valid_r || token_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid_r <= 1'b0;
    end else if (o_frame_ready) begin
      token_valid_r <= i_frame_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_frame_ready && i_frame_valid) begin
      token_r <= i_frame;
    end
  end

  assign current = channel_r[token_r.channel];
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel_busy
    assign channel_busy[channel] = half_busy_r[channel*HALVES+:HALVES];
  end

  // Writer
  always_comb begin
    logic [              7:0] shifter;
    logic [  SCRAMBLER_W-1:0] scrambler;
    logic [PARTIAL_COUNT_W:0] count;
    logic                     feedback;
    logic                     abort_frame;

    updated = current;
    byte_done = 1'b0;
    byte_value = '0;
    write_byte = 1'b0;
    claim = 1'b0;
    free_current = 1'b0;
    discard_channel = 1'b0;
    push_job = 1'b0;
    codeword_end = 1'b0;
    push_open = 1'b0;
    set_close = 1'b0;
    close_status = STATUS_ABORTED;
    overrun_event = 1'b0;
    abort_frame = 1'b0;

    job = '0;
    job.channel = token_r.channel;
    job.half = current.half;
    job.final_codeword = (current.remaining == '0);
    job.length = current.data_bytes + GF_W'(RS_PARITY);
    job.erasure_enable = erasure_enable;
    job.erasure_count = erasure_count;
    job.erasure_position = erasure_position;

    // Descramble and pack, first bit in the highest used position
    shifter = {1'b0, current.partial};
    scrambler = current.scrambler;
    count = {1'b0, current.partial_bits};
    for (int step = 0; step < 3; step++) begin
      if (step < int'(token_r.bit_count)) begin
        feedback = scrambler[SCRAMBLER_W-1] ^ scrambler[SCRAMBLER_W-2];
        shifter = {
          shifter[6:0], 1'(token_r.bits >> (token_r.bit_count - 2'(step) - 2'd1)) ^ feedback
        };
        scrambler = {scrambler[SCRAMBLER_W-2:0], feedback};
        count = count + 1'b1;
        if (count == 4'd8) begin
          byte_done = 1'b1;
          byte_value = shifter;
          count = '0;
        end
      end
    end

    for (int term = 0; term < RS_PARITY; term++) begin
      job.syndrome[term] = gf_mul(current.syndrome[term], syndrome_factor(term)) ^ byte_value;
    end

    case (token_r.kind)
      FRAME_OPEN: begin
        abort_frame = (current.state == WRITER_ACTIVE);
        if (record_open_r[token_r.channel]) begin
          updated.state = WRITER_DISCARD;
          overrun_event = 1'b1;
        end else begin
          push_open = 1'b1;
          updated.state = WRITER_ACTIVE;
          updated.scrambler = SCRAMBLER_SEED_TOP | SCRAMBLER_W'({token_r.header.frame_type,
                                                                 token_r.header.frame_sequence});
          updated.partial = '0;
          updated.partial_bits = '0;
          updated.byte_index = '0;
          updated.codeword = '0;
          updated.data_bytes = codeword_bytes(token_r.header.length);
          updated.remaining = token_r.header.length -
              LENGTH_W'(codeword_bytes(token_r.header.length));
          updated.syndrome = '0;
        end
      end

      FRAME_BITS: begin
        if (current.state == WRITER_ACTIVE) begin
          updated.scrambler = scrambler;
          updated.partial = shifter[PARTIAL_W-1:0];
          updated.partial_bits = count[PARTIAL_COUNT_W-1:0];
          if (byte_done) begin
            updated.syndrome   = job.syndrome;
            updated.byte_index = current.byte_index + 1'b1;
            if (current.byte_index < current.data_bytes) begin
              if (current.byte_index == '0 && channel_busy[token_r.channel][current.half]) begin
                updated.state = WRITER_DISCARD;
                set_close = 1'b1;
                close_status = STATUS_OVERRUN;
                overrun_event = 1'b1;
              end else begin
                claim = (current.byte_index == '0);
                write_byte = 1'b1;
              end
            end
            if (current.byte_index == job.length - 1'b1) begin
              codeword_end = 1'b1;
              if (queue_full) begin
                free_current = 1'b1;
                set_close = 1'b1;
                close_status = STATUS_OVERRUN;
                overrun_event = 1'b1;
                updated.state = job.final_codeword ? WRITER_IDLE : WRITER_DISCARD;
              end else begin
                push_job = 1'b1;
                updated.state = job.final_codeword ? WRITER_IDLE : WRITER_ACTIVE;
              end
              updated.byte_index = '0;
              updated.codeword = current.codeword + 1'b1;
              updated.half = !current.half;
              updated.syndrome = '0;
              updated.data_bytes = codeword_bytes(current.remaining);
              updated.remaining = current.remaining - LENGTH_W'(codeword_bytes(current.remaining));
            end
          end
          // A last token before the frame is complete closes it as aborted
          if (token_r.last && updated.state == WRITER_ACTIVE) begin
            abort_frame = 1'b1;
          end
        end
        if (token_r.last && updated.state == WRITER_DISCARD) begin
          updated.state = WRITER_IDLE;
        end
      end

      FRAME_ABORT: begin
        abort_frame = (current.state == WRITER_ACTIVE);
        if (current.state != WRITER_IDLE) begin
          updated.state = WRITER_IDLE;
        end
      end

      default: begin
      end
    endcase

    // Abort: queued halves are dropped, the half being filled is freed
    if (abort_frame) begin
      set_close = 1'b1;
      close_status = STATUS_ABORTED;
      discard_channel = 1'b1;
      if (updated.state == WRITER_ACTIVE) begin
        updated.state = WRITER_IDLE;
      end
      if (token_r.kind == FRAME_BITS ? updated.byte_index != '0 : current.byte_index != '0) begin
        free_current = 1'b1;
      end
    end
  end

  // Per-channel writer state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        channel_r[channel].state <= WRITER_IDLE;
        channel_r[channel].half  <= 1'b0;
      end
    end else if (token_fire) begin
      channel_r[token_r.channel] <= updated;
    end
  end

  // Erasure candidates, beside the syndromes
  lrx_payload_erasure u_erasure (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_take       (o_frame_ready && i_frame_valid),
      .i_erasure_enable   (i_erasure_enable),
      .i_erasure_threshold(i_erasure_threshold),
      .i_erasure_max      (i_erasure_max),
      .i_fire             (token_fire),
      .i_channel          (token_r.channel),
      .i_open             (token_r.kind == FRAME_OPEN),
      .i_abort            (token_r.kind == FRAME_ABORT),
      .i_active           (token_r.kind == FRAME_BITS && current.state == WRITER_ACTIVE),
      .i_bit_count        (token_r.bit_count),
      .i_reliability      (token_r.reliability),
      .i_partial_bits     (current.partial_bits),
      .i_byte_index       (current.byte_index),
      .i_codeword_end     (codeword_end),
      .i_push_job         (push_job),
      .o_byte_done        (erasure_byte_done),
      .o_job_enable       (erasure_enable),
      .o_job_count        (erasure_count),
      .o_job_position     (erasure_position)
  );

  // A data byte needs the port now and in the next cycle. Any bits token
  // waits behind a write-back, which keeps o_frame_ready off the writer logic.
  // It also waits one cycle after the drain was refused the port, so that a
  // flood of tokens cannot starve the drain.
  assign token_go = !((write_valid_r || drain_waited_r) && token_r.kind == FRAME_BITS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r  <= 1'b0;
      drain_waited_r <= 1'b0;
    end else begin
      write_valid_r  <= token_fire && write_byte;
      drain_waited_r <= drain_ram_request && !drain_ram_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (token_fire && write_byte) begin
      write_address_r <= buffer_address(
          token_r.channel, current.half, current.byte_index[BYTE_INDEX_W-1:LANE_W]
      );
      write_lane_r <= current.byte_index[LANE_W-1:0];
      write_byte_r <= byte_value;
    end
  end

  always_comb begin
    merged_word = ram_read_data;
    merged_word[write_lane_r*8+:8] = write_byte_r;
  end

  // Buffer port: the writer first, the drain in free cycles
  assign drain_ram_grant = drain_ram_request && !(token_fire && write_byte) && !write_valid_r;
  assign ram_enable = (token_fire && write_byte) || write_valid_r || drain_ram_grant;
  assign ram_write = write_valid_r;
  always_comb begin
    if (write_valid_r) begin
      ram_address = write_address_r;
    end else if (token_fire && write_byte) begin
      ram_address =
          buffer_address(token_r.channel, current.half, current.byte_index[BYTE_INDEX_W-1:LANE_W]);
    end else begin
      ram_address = drain_ram_address;
    end
  end

  lrx_ram_sp #(
      .DEPTH(BUFFER_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_en   (ram_enable),
      .i_we   (ram_write),
      .i_addr (ram_address),
      .i_wdata(merged_word),
      .o_rdata(ram_read_data)
  );

  // Codeword halves
  always_comb begin
    logic [$clog2(HALF_SLOTS)-1:0] slot;
    half_busy_nxt = half_busy_r;
    half_info_nxt = half_info_r;
    slot = {token_r.channel, current.half};
    if (token_fire && claim) begin
      half_busy_nxt[slot] = 1'b1;
      half_info_nxt[slot].codeword = current.codeword;
      half_info_nxt[slot].data_bytes = current.data_bytes;
      half_info_nxt[slot].final_codeword = (current.remaining == '0);
      half_info_nxt[slot].keep = 1'b1;
    end
    if (token_fire && discard_channel) begin
      half_info_nxt[{token_r.channel, 1'b0}].keep = 1'b0;
      half_info_nxt[{token_r.channel, 1'b1}].keep = 1'b0;
    end
    if (token_fire && free_current) begin
      half_busy_nxt[slot] = 1'b0;
    end
    if (drain_drop) begin
      half_busy_nxt[{drain_drop_channel, drain_drop_half}] = 1'b0;
    end
    if (drain_free) begin
      half_busy_nxt[{drain_free_channel, drain_free_half}] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_busy_r <= '0;
    end else begin
      half_busy_r <= half_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    half_info_r <= half_info_nxt;
  end

  // Job queue
  lrx_job_queue u_job_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (token_fire && push_job),
      .i_job  (job),
      .o_full (queue_full),
      .o_valid(o_job_valid),
      .o_job  (o_job),
      .i_ready(i_job_ready)
  );

  // Opens wait here for the output. At most one per channel is queued,
  // because a channel opens again only after its close has gone out.
  assign open_entry.channel = token_r.channel;
  assign open_entry.header  = token_r.header;

  lrx_fifo #(
      .WIDTH(OPEN_W),
      .DEPTH(NUM_CHANNELS)
  ) u_open_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (token_fire && push_open),
      .i_data (open_entry),
      .o_full (open_full),
      .i_pop  (open_pop),
      .o_data (open_head),
      .o_empty(open_empty),
      .o_count(open_count)
  );

  // Drain
  lrx_payload_drain u_drain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_result_valid    (i_result_valid),
      .i_result          (i_result),
      .o_result_ready    (o_result_ready),
      .i_half_info       (half_info_r),
      .i_open_sent       (open_sent_r),
      .o_ram_request     (drain_ram_request),
      .o_ram_address     (drain_ram_address),
      .i_ram_grant       (drain_ram_grant),
      .i_ram_data        (ram_read_data),
      .o_drop            (drain_drop),
      .o_drop_channel    (drain_drop_channel),
      .o_drop_half       (drain_drop_half),
      .o_free            (drain_free),
      .o_free_channel    (drain_free_channel),
      .o_free_half       (drain_free_half),
      .o_account         (drain_account),
      .o_account_channel (drain_account_channel),
      .o_account_codeword(drain_account_codeword),
      .o_account_failed  (drain_account_failed),
      .o_account_count   (drain_account_count),
      .o_account_errata  (drain_account_errata),
      .o_account_conflict(drain_account_conflict),
      .o_token_valid     (drain_token_valid),
      .o_token           (drain_token),
      .i_token_ready     (drain_token_ready)
  );

  // Early closes wait for the open and for every half of the channel
  always_comb begin
    close_any = 1'b0;
    close_channel = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      close_ready[channel] = close_pending_r[channel] && open_sent_r[channel]
          && (channel_busy[channel] == '0);
    end
    for (int channel = NUM_CHANNELS - 1; channel >= 0; channel--) begin
      if (close_ready[channel]) begin
        close_any = 1'b1;
        close_channel = CHAN_W'(channel);
      end
    end
  end

  // Record output: opens, then early closes, then the drain
  assign record_load = !record_valid_r || i_record_ready;
  assign load_open = record_load && !open_empty;
  assign load_close = record_load && open_empty && close_any;
  assign load_drain = record_load && open_empty && !close_any && drain_token_valid;
  assign open_pop = load_open;
  assign drain_token_ready = load_drain;
  assign o_record_valid = record_valid_r;
  assign o_record = record_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= 1'b0;
    end else if (record_load) begin
      record_valid_r <= load_open || load_close || load_drain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_open) begin
      record_r <= '0;
      record_r.kind <= RECORD_OPEN;
      record_r.channel <= open_head.channel;
      record_r.header <= open_head.header;
    end else if (load_close) begin
      record_r <= '0;
      record_r.kind <= RECORD_CLOSE;
      record_r.channel <= close_channel;
      record_r.status <= close_status_r[close_channel];
      record_r.corrected_bytes <= corrected_r[close_channel];
      record_r.failed_codewords <= failed_r[close_channel];
      record_r.errata_corrected <= errata_r[close_channel];
      record_r.conflict <= conflict_r[close_channel];
    end else if (load_drain) begin
      record_r <= drain_token;
      if (drain_token.kind == RECORD_CLOSE) begin
        record_r.corrected_bytes <= corrected_r[drain_token.channel];
        record_r.failed_codewords <= failed_r[drain_token.channel];
        record_r.errata_corrected <= errata_r[drain_token.channel];
        record_r.conflict <= conflict_r[drain_token.channel];
      end
    end
  end

  // Per-channel record state
  always_comb begin
    record_open_nxt = record_open_r;
    open_sent_nxt = open_sent_r;
    close_pending_nxt = close_pending_r;
    close_status_nxt = close_status_r;
    corrected_nxt = corrected_r;
    failed_nxt = failed_r;
    errata_nxt = errata_r;
    conflict_nxt = conflict_r;

    if (load_open) begin
      open_sent_nxt[open_head.channel] = 1'b1;
    end
    if (load_close) begin
      close_pending_nxt[close_channel] = 1'b0;
      record_open_nxt[close_channel]   = 1'b0;
    end
    if (load_drain && drain_token.kind == RECORD_CLOSE) begin
      record_open_nxt[drain_token.channel] = 1'b0;
    end
    if (drain_account) begin
      corrected_nxt[drain_account_channel] = corrected_r[drain_account_channel]
          + 16'(drain_account_count);
      if (drain_account_failed) begin
        failed_nxt[drain_account_channel][drain_account_codeword] = 1'b1;
      end
      if (drain_account_errata) begin
        errata_nxt[drain_account_channel] = 1'b1;
      end
      if (drain_account_conflict) begin
        conflict_nxt[drain_account_channel] = 1'b1;
      end
    end
    if (token_fire && push_open) begin
      record_open_nxt[token_r.channel] = 1'b1;
      open_sent_nxt[token_r.channel] = 1'b0;
      corrected_nxt[token_r.channel] = '0;
      failed_nxt[token_r.channel] = '0;
      errata_nxt[token_r.channel] = 1'b0;
      conflict_nxt[token_r.channel] = 1'b0;
    end
    if (token_fire && set_close) begin
      close_pending_nxt[token_r.channel] = 1'b1;
      close_status_nxt[token_r.channel]  = close_status;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_open_r <= '0;
      open_sent_r <= '0;
      close_pending_r <= '0;
      close_status_r <= {NUM_CHANNELS{STATUS_OK}};
      corrected_r <= '0;
      failed_r <= '0;
      errata_r <= '0;
      conflict_r <= '0;
    end else begin
      record_open_r <= record_open_nxt;
      open_sent_r <= open_sent_nxt;
      close_pending_r <= close_pending_nxt;
      close_status_r <= close_status_nxt;
      corrected_r <= corrected_nxt;
      failed_r <= failed_nxt;
      errata_r <= errata_nxt;
      conflict_r <= conflict_nxt;
    end
  end

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_r <= 1'b0;
      failed_event_r <= 1'b0;
      errata_event_r <= 1'b0;
      conflict_event_r <= 1'b0;
    end else begin
      overrun_r <= token_fire && overrun_event;
      failed_event_r <= drain_account && drain_account_failed;
      errata_event_r <= drain_account && drain_account_errata;
      conflict_event_r <= drain_account && drain_account_conflict;
    end
  end

  always_ff @(posedge i_clk) begin
    overrun_channel_r <= token_r.channel;
    failed_channel_r  <= drain_account_channel;
  end

  assign o_overrun.valid = overrun_r;
  assign o_overrun.channel = overrun_channel_r;
  assign o_failed_codeword.valid = failed_event_r;
  assign o_failed_codeword.channel = failed_channel_r;
  assign o_errata_codeword.valid = errata_event_r;
  assign o_errata_codeword.channel = failed_channel_r;
  assign o_conflict.valid = conflict_event_r;
  assign o_conflict.channel = failed_channel_r;

`ifndef SYNTHESIS
  // Per-channel record order, tracked from the output
  typedef enum logic [1:0] {
    ORDER_CLOSED,
    ORDER_OPEN
  } order_state_e;
  order_state_e order_r[NUM_CHANNELS];
  logic order_in_burst_r;
  chan_t order_burst_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        order_r[channel] <= ORDER_CLOSED;
      end
      order_in_burst_r <= 1'b0;
    end else if (o_record_valid && i_record_ready) begin
      case (o_record.kind)
        RECORD_OPEN:  order_r[o_record.channel] <= ORDER_OPEN;
        RECORD_CLOSE: order_r[o_record.channel] <= ORDER_CLOSED;
        default: begin
          order_in_burst_r <= !o_record.burst_last;
          order_burst_channel_r <= o_record.channel;
        end
      endcase
    end
  end

  // Halves being filled by the writer, and the next codeword each record drains
  logic [HALF_SLOTS-1:0] filling_r;
  logic [CW_INDEX_W-1:0] next_drained_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filling_r <= '0;
    end else begin
      if (token_fire && claim) begin
        filling_r[{token_r.channel, current.half}] <= 1'b1;
      end
      if (token_fire && (push_job || free_current)) begin
        filling_r[{token_r.channel, current.half}] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (token_fire && push_open) begin
      next_drained_r[token_r.channel] <= '0;
    end
    if (drain_account) begin
      next_drained_r[drain_account_channel] <= drain_account_codeword + 1'b1;
    end
  end

  a_write_only_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_fire && write_byte && !claim |-> filling_r[{
    token_r.channel, current.half
  }]);

  a_drain_not_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && o_result_ready |-> !filling_r[{
    i_result.channel, i_result.half
  }]);

  a_drain_in_codeword_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_account |-> drain_account_codeword == next_drained_r[drain_account_channel]);

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_valid && !o_frame_ready |=> i_frame_valid && $stable(
      i_frame
  ));

  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && !i_record_ready |=> o_record_valid && $stable(
      o_record
  ));

  a_ready_stall_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_frame_ready ##1 !o_frame_ready |=> o_frame_ready);

  a_drain_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_waited_r && !write_valid_r && drain_ram_request |-> drain_ram_grant);

  a_open_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && o_record.kind == RECORD_OPEN |-> order_r[o_record.channel] == ORDER_CLOSED);

  a_data_close_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && o_record.kind != RECORD_OPEN |-> order_r[o_record.channel] == ORDER_OPEN);

  a_burst_not_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_record_valid && o_record.kind == RECORD_DATA && order_in_burst_r
      |-> o_record.channel == order_burst_channel_r && !o_record.burst_first);

  a_open_queue_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_fire && push_open |-> !open_full);

  a_open_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_count) <= $countones(
      record_open_r & ~open_sent_r
  ));

  a_job_queue_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_fire && push_job |-> !queue_full);

  a_no_write_into_draining_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_fire && write_byte && !claim |-> half_busy_r[{
    token_r.channel, current.half
  }]);

  a_claim_free_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_fire && claim |-> !half_busy_r[{
    token_r.channel, current.half
  }]);

  a_no_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_valid_r && token_fire && write_byte));

  a_frame_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_valid_r && token_r.kind == FRAME_OPEN
      |-> token_r.header.length >= LENGTH_W'(MIN_FRAME_BYTES)
      && token_r.header.length <= LENGTH_W'(MAX_FRAME_BYTES));

  a_open_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_fire && token_r.kind == FRAME_OPEN |-> current.state != WRITER_ACTIVE);

  a_bit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_valid_r && token_r.kind == FRAME_BITS |-> token_r.bit_count != '0);

  // Erasure candidates on the jobs
  function automatic logic positions_in_codeword(
      erasure_count_t count, erasure_positions_t positions, logic [GF_W-1:0] length);
    logic contained;
    contained = 1'b1;
    for (int slot = 0; slot < ERASURE_MAX; slot++) begin
      if (erasure_count_t'(slot) < count && positions[slot] >= length) begin
        contained = 1'b0;
      end
    end
    return contained;
  endfunction

  function automatic logic parity_candidate(erasure_count_t count, erasure_positions_t positions,
                                            logic [GF_W-1:0] length);
    logic parity;
    parity = 1'b0;
    for (int slot = 0; slot < ERASURE_MAX; slot++) begin
      if (erasure_count_t'(slot) < count && positions[slot] >= length - GF_W'(RS_PARITY)) begin
        parity = 1'b1;
      end
    end
    return parity;
  endfunction

  a_erasure_byte_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_fire && token_r.kind == FRAME_BITS && current.state == WRITER_ACTIVE
      |-> erasure_byte_done == byte_done);

  a_erasure_positions_in_codeword :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_fire && push_job
      |-> positions_in_codeword(
      job.erasure_count, job.erasure_position, job.length
  ));

  a_erasure_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_fire && push_job |-> job.erasure_count <= erasure_count_t'(ERASURE_MAX)
      && (job.erasure_enable || job.erasure_count == '0));

  cover_erasure_parity_candidate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    token_fire && push_job && parity_candidate(
      job.erasure_count, job.erasure_position, job.length
  ));
`endif

endmodule
