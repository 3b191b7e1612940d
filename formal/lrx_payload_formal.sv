// Per-channel record order of lrx_payload under a legal frame source, a
// free-stalling decoder and a free-stalling DMA
module lrx_payload_formal
  import lrx_pkg::*;
  import lrx_payload_pkg::BEAT_BYTES;
#(
    parameter int CHANNEL_BITS = 1,
    parameter int LENGTH_BITS  = 1,
    parameter bit HOLD_RESET   = 1'b1,
    parameter int PREFIX       = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame source
    input logic         i_valid,
    input frame_token_t i_frame,

    // Decoder
    input logic                                 i_job_take,
    input logic                                 i_result_give,
    input logic                                 i_failed,
    input logic                                 i_errata,
    input logic                                 i_conflict,
    input logic [       CORRECTION_COUNT_W-1:0] i_count,
    input logic [CORRECTIONS_MAX-1:0][GF_W-1:0] i_position,
    input logic [CORRECTIONS_MAX-1:0][GF_W-1:0] i_value,

    // Erasure settings, any value the register block can hold
    input logic           i_erasure_enable,
    input reliability_t   i_erasure_threshold,
    input erasure_count_t i_erasure_max,

    // DMA
    input logic i_record_ready
);

  // Tokens are kept to the lowest 2**CHANNEL_BITS channels and frames to
  // 1 .. 2**LENGTH_BITS bytes
  localparam chan_t CHANNEL_MASK = chan_t'((1 << CHANNEL_BITS) - 1);
  localparam int DECODER_JOBS = 2;
  localparam int DECODER_COUNT_W = $clog2(DECODER_JOBS + 1);
  localparam int PENDING_W = 3;
  localparam int CODEWORD_W = CW_INDEX_W + 1;

  // Codewords of a frame and the offset of each codeword's first beat
  function automatic logic [CODEWORD_W-1:0] codewords_of(input logic [LENGTH_W-1:0] length);
    logic [CODEWORD_W-1:0] count;
    count = '0;
    for (int index = 0; index < MAX_CODEWORDS; index++) begin
      if (32'(length) > RS_K * index) count = count + 1'b1;
    end
    return count;
  endfunction

  function automatic logic [SLOT_OFFSET_W-1:0] first_offset(input logic [CODEWORD_W-1:0] index);
    logic [SLOT_OFFSET_W-1:0] base;
    base = SLOT_OFFSET_W'(RECORD_HEADER_BYTES) + SLOT_OFFSET_W'(index) * SLOT_OFFSET_W'(RS_K);
    return {base[SLOT_OFFSET_W-1:4], 4'd0};
  endfunction

  // A deep bounded proof can skip the slow start of a record. The first
  // PREFIX tokens are then a FRAME_OPEN of a one-byte frame on channel 0 and
  // three-bit FRAME_BITS tokens of that frame, and every input is free after
  // them. The prefix leaves the stalls of the decoder and the DMA free.
  localparam int PREFIX_W = 6;
  logic [PREFIX_W-1:0] prefix_r;
  logic                prefix;

  assign prefix = prefix_r < PREFIX_W'(PREFIX);

  // Frame source: OPEN outside a frame, BITS inside one, ABORT anywhere. A
  // token refused by the unit is offered again unchanged.
  frame_token_t offer;
  logic         offer_legal;
  logic         frame_valid;
  frame_token_t frame;
  logic         frame_ready;
  logic         frame_fire;
  chan_mask_t   in_frame_r;
  logic         held_r;
  frame_token_t held_token_r;

  always_comb begin
    offer = i_frame;
    offer.channel = i_frame.channel & CHANNEL_MASK;
    offer.header.length = LENGTH_W'(i_frame.header.length[LENGTH_BITS-1:0]) + 1'b1;
    if (prefix) begin
      offer.kind = (prefix_r == '0) ? FRAME_OPEN : FRAME_BITS;
      offer.channel = '0;
      offer.bit_count = 2'd3;
      offer.last = 1'b0;
      offer.header.length = LENGTH_W'(1);
    end
    case (offer.kind)
      FRAME_OPEN:  offer_legal = !in_frame_r[offer.channel];
      FRAME_BITS:  offer_legal = in_frame_r[offer.channel] && offer.bit_count != '0;
      FRAME_ABORT: offer_legal = 1'b1;
      default:     offer_legal = 1'b0;
    endcase
  end

  assign frame_valid = held_r || ((i_valid || prefix) && offer_legal);
  assign frame = held_r ? held_token_r : offer;
  assign frame_fire = frame_valid && frame_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= '0;
      held_r <= 1'b0;
      prefix_r <= '0;
    end else begin
      held_r <= frame_valid && !frame_ready;
      if (frame_fire && prefix) prefix_r <= prefix_r + 1'b1;
      if (frame_fire) begin
        case (frame.kind)
          FRAME_OPEN:  in_frame_r[frame.channel] <= 1'b1;
          FRAME_BITS:  if (frame.last) in_frame_r[frame.channel] <= 1'b0;
          default:     in_frame_r[frame.channel] <= 1'b0;
        endcase
      end
    end
    held_token_r <= frame;
  end

  // Decoder: takes up to two jobs and returns them in order after any delay,
  // with any correction or failure. A result on offer stays until taken. A
  // conflict is a failure, and an errata correction is not.
  typedef struct packed {
    chan_t                                channel;
    logic                                 half;
    logic                                 final_codeword;
    logic                                 failed;
    logic                                 errata;
    logic                                 conflict;
    logic [CORRECTION_COUNT_W-1:0]        count;
    logic [CORRECTIONS_MAX-1:0][GF_W-1:0] position;
    logic [CORRECTIONS_MAX-1:0][GF_W-1:0] value;
  } decoder_entry_t;

  logic                                job_valid;
  rs_job_t                             job;
  logic                                job_ready;
  logic                                job_fire;
  logic                                result_valid;
  rs_result_t                          result;
  logic                                result_ready;
  logic                                result_fire;
  decoder_entry_t [DECODER_JOBS-1:0]   decoder_r;
  logic           [DECODER_COUNT_W-1:0] decoder_count_r;
  logic                                result_held_r;

  assign job_ready = i_job_take && decoder_count_r < DECODER_COUNT_W'(DECODER_JOBS);
  assign job_fire = job_valid && job_ready;
  assign result_valid = decoder_count_r != '0 && (result_held_r || i_result_give);
  assign result_fire = result_valid && result_ready;

  always_comb begin
    result = '0;
    result.channel = decoder_r[0].channel;
    result.half = decoder_r[0].half;
    result.final_codeword = decoder_r[0].final_codeword;
    result.failed = decoder_r[0].failed;
    result.errata = decoder_r[0].errata;
    result.conflict = decoder_r[0].conflict;
    result.count = decoder_r[0].count;
    result.position = decoder_r[0].position;
    result.value = decoder_r[0].value;
  end

  always_ff @(posedge i_clk) begin
    decoder_entry_t entry;
    entry.channel = job.channel;
    entry.half = job.half;
    entry.final_codeword = job.final_codeword;
    entry.failed = i_failed || i_conflict;
    entry.errata = i_errata && !i_failed && !i_conflict;
    entry.conflict = i_conflict;
    entry.count = (i_count > CORRECTION_COUNT_W'(CORRECTIONS_MAX))
        ? CORRECTION_COUNT_W'(CORRECTIONS_MAX) : i_count;
    entry.position = i_position;
    entry.value = i_value;
    if (!i_rst_n) begin
      decoder_count_r <= '0;
      result_held_r <= 1'b0;
    end else begin
      result_held_r <= result_valid && !result_ready;
      if (result_fire) begin
        decoder_r[0] <= decoder_r[1];
      end
      if (job_fire) begin
        decoder_r[int'(decoder_count_r) - int'(result_fire)] <= entry;
      end
      decoder_count_r <= decoder_count_r + DECODER_COUNT_W'(job_fire)
          - DECODER_COUNT_W'(result_fire);
    end
  end

  // Unit under proof
  logic          record_valid;
  record_token_t record;
  logic          record_fire;
  chan_event_t   overrun;
  chan_event_t   failed_codeword;
  chan_event_t   errata_codeword;
  chan_event_t   conflict;
  erasure_count_t erasure_max;

  // The register block stores a MAX of 0 as 1 and above 5 as 5
  assign erasure_max = (i_erasure_max == '0) ? erasure_count_t'(1)
      : (i_erasure_max > erasure_count_t'(ERASURE_MAX)) ? erasure_count_t'(ERASURE_MAX)
      : i_erasure_max;

  lrx_payload u_payload (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_valid      (frame_valid),
      .i_frame            (frame),
      .o_frame_ready      (frame_ready),
      .o_job_valid        (job_valid),
      .o_job              (job),
      .i_job_ready        (job_ready),
      .i_result_valid     (result_valid),
      .i_result           (result),
      .o_result_ready     (result_ready),
      .o_record_valid     (record_valid),
      .o_record           (record),
      .i_record_ready     (i_record_ready),
      .o_overrun          (overrun),
      .o_failed_codeword  (failed_codeword),
      .o_errata_codeword  (errata_codeword),
      .o_conflict         (conflict),
      .i_erasure_enable   (i_erasure_enable),
      .i_erasure_threshold(i_erasure_threshold),
      .i_erasure_max      (erasure_max)
  );

  assign record_fire = record_valid && i_record_ready;

  // Jobs of each channel between the push into the job queue and the result
  // taken by the drain
  logic                                   job_push;
  chan_t                                  job_push_channel;
  logic [NUM_CHANNELS-1:0][PENDING_W-1:0] pending_r;

  assign job_push = u_payload.token_fire && u_payload.push_job;
  assign job_push_channel = u_payload.job.channel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        pending_r[channel] <= pending_r[channel]
            + PENDING_W'(job_push && job_push_channel == chan_t'(channel))
            - PENDING_W'(result_fire && result.channel == chan_t'(channel));
      end
    end
  end

  // Record stream as the DMA sees it
  chan_mask_t                                 open_r;
  logic       [NUM_CHANNELS-1:0][CODEWORD_W-1:0] expected_r;
  logic       [NUM_CHANNELS-1:0][CODEWORD_W-1:0] next_codeword_r;
  logic                                       in_burst_r;
  chan_t                                      burst_channel_r;
  logic       [SLOT_OFFSET_W-1:0]             burst_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      in_burst_r <= 1'b0;
    end else if (record_fire) begin
      case (record.kind)
        RECORD_OPEN: begin
          open_r[record.channel] <= 1'b1;
          expected_r[record.channel] <= codewords_of(record.header.length);
          next_codeword_r[record.channel] <= '0;
        end
        RECORD_CLOSE: begin
          open_r[record.channel] <= 1'b0;
        end
        default: begin
          in_burst_r <= !record.burst_last;
          burst_channel_r <= record.channel;
          burst_offset_r <= record.offset + SLOT_OFFSET_W'(BEAT_BYTES);
          if (record.burst_last) begin
            next_codeword_r[record.channel] <= next_codeword_r[record.channel] + 1'b1;
          end
        end
      endcase
    end
  end

  // Offers held by the DMA
  logic record_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_held_r <= 1'b0;
    end else begin
      record_held_r <= record_valid && !i_record_ready;
    end
  end

  // Property terms
  chan_t                 channel;
  logic [CODEWORD_W-1:0] codeword;
  logic                  open_in_order;
  logic                  inside_record;
  logic                  burst_start_right;
  logic                  burst_beat_right;
  logic                  final_flag_right;
  logic                  close_complete;
  logic                  close_after_all;
  logic                  open_length_legal;
  logic                  pending_bounded;
  logic                  result_expected;

  assign channel = record.channel;
  assign codeword = next_codeword_r[channel];
  assign open_in_order = !(record_fire && record.kind == RECORD_OPEN) || !open_r[channel];
  assign inside_record = !(record_fire && record.kind != RECORD_OPEN) || open_r[channel];
  assign burst_start_right = !(record_fire && record.kind == RECORD_DATA && record.burst_first)
      || (!in_burst_r && codeword < expected_r[channel] && record.offset == first_offset(codeword));
  assign burst_beat_right = !(record_fire && record.kind == RECORD_DATA && !record.burst_first)
      || (in_burst_r && burst_channel_r == channel && record.offset == burst_offset_r);
  assign final_flag_right = !(record_fire && record.kind == RECORD_DATA)
      || record.final_codeword == (codeword + 1'b1 == expected_r[channel]);
  // A CLOSE frees the channel for its next frame as soon as it is loaded, so
  // its jobs are counted in the first cycle it is offered
  assign close_complete = !(record_valid && !record_held_r && record.kind == RECORD_CLOSE)
      || (!(in_burst_r && burst_channel_r == channel) && pending_r[channel] == '0);
  assign close_after_all = !(record_fire && record.kind == RECORD_CLOSE
                             && record.status == STATUS_OK) || codeword == expected_r[channel];
  assign open_length_legal = !(record_valid && record.kind == RECORD_OPEN)
      || (record.header.length != '0
          && record.header.length <= LENGTH_W'(1 << LENGTH_BITS));
  assign result_expected = !result_fire || pending_r[result.channel] != '0;

  always_comb begin
    pending_bounded = 1'b1;
    for (int index = 0; index < NUM_CHANNELS; index++) begin
      if (pending_r[index] > PENDING_W'(2)) pending_bounded = 1'b0;
    end
  end

  // Erasure candidates: the list of the token's channel is sorted and within
  // the frame's F, a job's positions lie inside its codeword, and a channel's
  // settings change only with its FRAME_OPEN
  logic           list_sorted;
  logic           list_bounded;
  logic           job_positions_right;
  logic           settings_held;
  logic           erasure_open_r;
  chan_t          erasure_channel_r;
  logic [NUM_CHANNELS-1:0][REL_W+ERASURE_COUNT_W:0] settings_r;
  logic [NUM_CHANNELS-1:0][REL_W+ERASURE_COUNT_W:0] settings_now;

  always_comb begin
    list_sorted = 1'b1;
    for (int slot = 1; slot < ERASURE_MAX; slot++) begin
      if (erasure_count_t'(slot) < u_payload.u_erasure.inserted.count) begin
        if (u_payload.u_erasure.inserted.entry[slot-1].reliability
            > u_payload.u_erasure.inserted.entry[slot].reliability
            || (u_payload.u_erasure.inserted.entry[slot-1].reliability
                == u_payload.u_erasure.inserted.entry[slot].reliability
                && u_payload.u_erasure.inserted.entry[slot-1].position
                >= u_payload.u_erasure.inserted.entry[slot].position)) begin
          list_sorted = 1'b0;
        end
      end
    end
    list_sorted = list_sorted || !u_payload.token_fire;
    list_bounded = !u_payload.token_fire
        || (u_payload.u_erasure.inserted.count <= u_payload.u_erasure.current.settings.limit
            && u_payload.u_erasure.current.settings.limit <= erasure_count_t'(ERASURE_MAX)
            && u_payload.u_erasure.current.settings.limit != '0);
    job_positions_right = 1'b1;
    for (int slot = 0; slot < ERASURE_MAX; slot++) begin
      if (job_push && (erasure_count_t'(slot) < u_payload.job.erasure_count
                       ? u_payload.job.erasure_position[slot] >= u_payload.job.length
                       : u_payload.job.erasure_position[slot] != '0)) begin
        job_positions_right = 1'b0;
      end
    end
    for (int index = 0; index < NUM_CHANNELS; index++) begin
      settings_now[index] = u_payload.u_erasure.channel_r[index].settings;
    end
    settings_held = 1'b1;
    for (int index = 0; index < NUM_CHANNELS; index++) begin
      if (!(erasure_open_r && erasure_channel_r == chan_t'(index))
          && settings_now[index] != settings_r[index]) begin
        settings_held = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    erasure_open_r <= u_payload.token_fire && u_payload.token_r.kind == FRAME_OPEN;
    erasure_channel_r <= u_payload.token_r.channel;
    settings_r <= settings_now;
  end

  logic past_valid_r;
  logic past_reset_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    past_reset_r <= i_rst_n;
  end

`ifdef FORMAL
  initial past_valid_r = 1'b0;

  // Start in reset, and stay out of it when HOLD_RESET is set
  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    else if (HOLD_RESET) assume (i_rst_n);
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      assert (open_in_order);
      assert (inside_record);
      assert (burst_start_right);
      assert (burst_beat_right);
      assert (final_flag_right);
      assert (close_complete);
      assert (close_after_all);
      assert (open_length_legal);
      assert (pending_bounded);
      assert (result_expected);
      assert (list_sorted);
      assert (list_bounded);
      assert (job_positions_right);
      if (past_reset_r) assert (settings_held);
    end
  end

  // Reachability
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      cover (record_fire && record.kind == RECORD_CLOSE && record.status == STATUS_OK
             && codeword != '0);
      cover (record_fire && record.kind == RECORD_CLOSE && record.status == STATUS_ABORTED);
      cover (record_fire && record.kind == RECORD_DATA && open_r[1:0] == 2'b11);
      cover (record_fire && record_held_r && record.kind == RECORD_DATA);
      cover (overrun.valid && open_r[overrun.channel]);
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_in_order)
  else $error("RECORD_OPEN on channel %0d, whose record is still open", channel);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inside_record)
  else $error("data or RECORD_CLOSE on channel %0d, which has no open record", channel);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_start_right)
  else $error("burst of channel %0d at offset %0d, expected codeword %0d of %0d",
              channel, record.offset, codeword, expected_r[channel]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_beat_right)
  else $error("beat of channel %0d at offset %0d outside a burst or out of place",
              channel, record.offset);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_flag_right)
  else $error("final_codeword %0d on codeword %0d of %0d", record.final_codeword, codeword,
              expected_r[channel]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_complete)
  else $error("RECORD_CLOSE offered on channel %0d inside a burst or with %0d jobs not returned",
              channel, pending_r[channel]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_after_all)
  else $error("STATUS_OK close on channel %0d after %0d of %0d codewords", channel, codeword,
              expected_r[channel]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_length_legal)
  else $error("RECORD_OPEN with frame length %0d", record.header.length);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_bounded)
  else $error("more than two jobs of one channel between push and result");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_sorted)
  else $error("erasure list of channel %0d out of order", u_payload.token_r.channel);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_bounded)
  else $error("erasure list of channel %0d longer than its F", u_payload.token_r.channel);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_positions_right)
  else $error("job of channel %0d with an erasure position outside its codeword",
              u_payload.job.channel);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) past_reset_r |-> settings_held)
  else $error("erasure settings changed without a FRAME_OPEN");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_expected)
  else $error("result of channel %0d with no job pending", result.channel);
`endif

endmodule
