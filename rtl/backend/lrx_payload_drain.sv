// Drain of the payload unit. For each decoder result it reads the data bytes
// of the codeword half 32 at a time, XORs the corrections in as the words
// arrive, and rotates the bytes into 16-byte beats at the codeword's offset in
// the record. A half of a discarded frame is freed without output, and the
// final codeword of a record is followed by its RECORD_CLOSE.

module lrx_payload_drain
  import lrx_pkg::*;
  import lrx_payload_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_result_valid,
    input  rs_result_t                            i_result,
    output logic                                  o_result_ready,
    input  half_info_t        [   HALF_SLOTS-1:0] i_half_info,
    input  chan_mask_t                            i_open_sent,
    output logic                                  o_ram_request,
    output logic              [BUFFER_ADDR_W-1:0] o_ram_address,
    input  logic                                  i_ram_grant,
    input  logic              [       WORD_W-1:0] i_ram_data,
    output logic                                  o_drop,
    output chan_t                                 o_drop_channel,
    output logic                                  o_drop_half,
    output logic                                  o_free,
    output chan_t                                 o_free_channel,
    output logic                                  o_free_half,
    output logic                                  o_account,
    output chan_t                                 o_account_channel,
    output logic              [   CW_INDEX_W-1:0] o_account_codeword,
    output logic                                  o_account_failed,
    output correction_count_t                     o_account_count,
    output logic                                  o_account_errata,
    output logic                                  o_account_conflict,
    output logic                                  o_token_valid,
    output record_token_t                         o_token,
    input  logic                                  i_token_ready
);

  localparam int RECORD_BASE = RECORD_HEADER_BYTES;
  localparam int BEAT_INDEX_W = 5;
  localparam int SHIFT_W = $clog2(BEAT_BYTES);
  localparam int CHUNK_W = BEAT_BYTES * 8;
  localparam int STROBE_INDEX_W = 9;

  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_START,
    DRAIN_STREAM,
    DRAIN_CLOSE
  } drain_state_e;

  drain_state_e                      state_r;
  drain_state_e                      state_nxt;
  rs_result_t                        result_r;
  half_info_t                        info_r;
  logic          [SLOT_OFFSET_W-1:0] base_r;
  logic          [ BEAT_INDEX_W-1:0] beats_r;
  logic          [ BEAT_INDEX_W-1:0] chunks_r;
  logic          [   WORD_INDEX_W:0] words_r;
  logic          [ BEAT_INDEX_W-1:0] beat_r;
  logic          [   WORD_INDEX_W:0] read_word_r;
  logic                              in_flight_r;
  logic                              word_valid_r;
  logic          [       WORD_W-1:0] word_r;
  logic          [      CHUNK_W-1:0] previous_r;
  logic                              out_valid_r;
  record_token_t                     out_r;
  logic                              out_frees_r;
  logic                              out_half_r;

  logic                              take;
  logic                              out_free;
  logic          [SLOT_OFFSET_W-1:0] base;
  logic          [      SHIFT_W-1:0] shift;
  logic                              need_chunk;
  logic                              emit;
  logic                              consume;
  logic                              last_beat;
  logic          [      CHUNK_W-1:0] chunk;
  logic          [    2*CHUNK_W-1:0] joined;
  logic          [      CHUNK_W-1:0] beat_data;
  logic          [   BEAT_BYTES-1:0] strobe;
  logic          [       WORD_W-1:0] corrected_word;
  logic          [SLOT_OFFSET_W-1:0] beat_offset;

  assign take = (state_r == DRAIN_IDLE) && i_result_valid;
  assign o_result_ready = (state_r == DRAIN_IDLE);
  assign out_free = !out_valid_r || i_token_ready;
  assign o_token_valid = out_valid_r;
  assign o_token = out_r;

  // Record offset of the codeword, 32 + 249 * index
  assign base = SLOT_OFFSET_W'(RECORD_BASE) + SLOT_OFFSET_W'(info_r.codeword) * SLOT_OFFSET_W'(RS_K);
  assign shift = base_r[SHIFT_W-1:0];

  // Word reads
  assign o_ram_request = (state_r == DRAIN_STREAM) && (read_word_r < words_r) && !in_flight_r
      && (!word_valid_r || consume);
  assign o_ram_address = buffer_address(
      result_r.channel, result_r.half, read_word_r[WORD_INDEX_W-1:0]
  );

  // Corrections, applied as the word arrives
  always_comb begin
    corrected_word = i_ram_data;
    if (!result_r.failed) begin
      for (int lane = 0; lane < WORD_BYTES; lane++) begin
        for (int slot = 0; slot < CORRECTIONS_MAX; slot++) begin
          if (slot < int'(result_r.count)
              && result_r.position[slot] == {read_word_r[WORD_INDEX_W-1:0] - 1'b1, LANE_W'(lane)})
          begin
            corrected_word[lane*8+:8] = corrected_word[lane*8+:8] ^ result_r.value[slot];
          end
        end
      end
    end
  end

  // Beat assembly
  assign need_chunk = beat_r < chunks_r;
  assign chunk = !need_chunk ? '0 : beat_r[0] ? word_r[CHUNK_W+:CHUNK_W] : word_r[0+:CHUNK_W];
  assign joined = {chunk, previous_r};
  assign beat_data = joined[(BEAT_BYTES-int'(shift))*8+:CHUNK_W];
  assign emit = (state_r == DRAIN_STREAM) && out_free && (!need_chunk || word_valid_r);
  assign consume = emit && need_chunk && (beat_r[0] || beat_r == chunks_r - 1'b1);
  assign last_beat = (beat_r == beats_r - 1'b1);
  assign beat_offset = {base_r[SLOT_OFFSET_W-1:SHIFT_W], SHIFT_W'(0)}
      + SLOT_OFFSET_W'({beat_r, SHIFT_W'(0)});

  // Lane holds codeword byte 16 * beat + lane - shift
  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      logic [STROBE_INDEX_W-1:0] position;
      position = STROBE_INDEX_W'({beat_r, SHIFT_W'(0)}) + STROBE_INDEX_W'(lane);
      strobe[lane] = (position >= STROBE_INDEX_W'(shift))
          && (position < STROBE_INDEX_W'(shift) + STROBE_INDEX_W'(info_r.data_bytes));
    end
  end

  // Result accounting and freeing
  assign o_account = (state_r == DRAIN_START) && info_r.keep && i_open_sent[result_r.channel];
  assign o_account_channel = result_r.channel;
  assign o_account_codeword = info_r.codeword;
  assign o_account_failed = result_r.failed;
  assign o_account_errata = result_r.errata && !result_r.failed;
  assign o_account_conflict = result_r.conflict;

  // An erased byte that was right gets a zero value and is not counted
  always_comb begin
    o_account_count = '0;
    if (!result_r.failed) begin
      for (int slot = 0; slot < CORRECTIONS_MAX; slot++) begin
        if (slot < int'(result_r.count) && result_r.value[slot] != '0) begin
          o_account_count = o_account_count + 1'b1;
        end
      end
    end
  end

  // A drained half is freed when its last beat leaves, so that an early close
  // of the channel cannot overtake that beat
  assign o_drop = (state_r == DRAIN_START) && !info_r.keep;
  assign o_drop_channel = result_r.channel;
  assign o_drop_half = result_r.half;
  assign o_free = out_valid_r && i_token_ready && out_frees_r;
  assign o_free_channel = out_r.channel;
  assign o_free_half = out_half_r;

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      DRAIN_IDLE: begin
        if (take) begin
          state_nxt = DRAIN_START;
        end
      end
      DRAIN_START: begin
        if (!info_r.keep) begin
          state_nxt = DRAIN_IDLE;
        end else if (i_open_sent[result_r.channel]) begin
          state_nxt = DRAIN_STREAM;
        end
      end
      DRAIN_STREAM: begin
        if (emit && last_beat) begin
          state_nxt = info_r.final_codeword ? DRAIN_CLOSE : DRAIN_IDLE;
        end
      end
      DRAIN_CLOSE: begin
        if (out_free) begin
          state_nxt = DRAIN_IDLE;
        end
      end
      default: begin
        state_nxt = DRAIN_IDLE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DRAIN_IDLE;
      in_flight_r <= 1'b0;
      word_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
      beat_r <= '0;
      read_word_r <= '0;
    end else begin
      state_r <= state_nxt;
      in_flight_r <= o_ram_request && i_ram_grant;
      if (in_flight_r) begin
        word_valid_r <= 1'b1;
      end else if (consume) begin
        word_valid_r <= 1'b0;
      end
      if (out_free) begin
        out_valid_r <= emit || (state_r == DRAIN_CLOSE);
      end
      if (state_r == DRAIN_START) begin
        beat_r <= '0;
        read_word_r <= '0;
      end else begin
        if (emit) begin
          beat_r <= beat_r + 1'b1;
        end
        if (o_ram_request && i_ram_grant) begin
          read_word_r <= read_word_r + 1'b1;
        end
      end
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    if (take) begin
      result_r <= i_result;
      info_r   <= i_half_info[{i_result.channel, i_result.half}];
    end
    if (state_r == DRAIN_START) begin
      base_r <= base;
      beats_r <= BEAT_INDEX_W'((9'(base[SHIFT_W-1:0]) + 9'(info_r.data_bytes) + 9'(BEAT_BYTES - 1))
          >> SHIFT_W);
      chunks_r <= BEAT_INDEX_W'((9'(info_r.data_bytes) + 9'(BEAT_BYTES - 1)) >> SHIFT_W);
      words_r <= (WORD_INDEX_W + 1)'((9'(info_r.data_bytes) + 9'(WORD_BYTES - 1)) >> LANE_W);
      previous_r <= '0;
    end else if (emit) begin
      previous_r <= chunk;
    end
    if (in_flight_r) begin
      word_r <= corrected_word;
    end
    if (out_free) begin
      out_frees_r <= emit && last_beat;
      out_half_r <= result_r.half;
      out_r <= '0;
      out_r.channel <= result_r.channel;
      if (state_r == DRAIN_CLOSE) begin
        out_r.kind   <= RECORD_CLOSE;
        out_r.status <= STATUS_OK;
      end else begin
        out_r.kind <= RECORD_DATA;
        out_r.offset <= beat_offset;
        out_r.burst_first <= (beat_r == '0);
        out_r.burst_last <= last_beat;
        out_r.final_codeword <= info_r.final_codeword;
        out_r.strobe <= strobe;
        for (int lane = 0; lane < BEAT_BYTES; lane++) begin
          out_r.data[lane*8+:8] <= strobe[lane] ? beat_data[lane*8+:8] : 8'd0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_token_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token_valid && !i_token_ready |=> o_token_valid && $stable(
      o_token
  ));

  a_beats_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == DRAIN_STREAM |-> beats_r <= BEAT_INDEX_W'(AXI_MAX_BEATS));

  a_strobe_inside_codeword :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token_valid && o_token.kind == RECORD_DATA
      |-> o_token.strobe != '0 && (o_token.burst_first || o_token.burst_last
      || o_token.strobe == '1));

  function automatic logic [CHUNK_W-1:0] strobe_mask(logic [BEAT_BYTES-1:0] lanes);
    logic [CHUNK_W-1:0] mask;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      mask[lane*8+:8] = {8{lanes[lane]}};
    end
    return mask;
  endfunction

  function automatic logic strobe_inside(logic [SLOT_OFFSET_W-1:0] offset,
                                         logic [BEAT_BYTES-1:0] lanes,
                                         logic [SLOT_OFFSET_W-1:0] first, logic [GF_W-1:0] count);
    logic within_codeword;
    within_codeword = 1'b1;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (lanes[lane] && (12'(offset) + 12'(lane) < 12'(first)
                          || 12'(offset) + 12'(lane) >= 12'(first) + 12'(count))) begin
        within_codeword = 1'b0;
      end
    end
    return within_codeword;
  endfunction

  a_data_zero_outside_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token_valid && o_token.kind == RECORD_DATA
      |-> (o_token.data & ~strobe_mask(
      o_token.strobe
  )) == '0);

  a_strobe_in_codeword_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) emit |-> strobe_inside(
      beat_offset, strobe, base_r, info_r.data_bytes
  ));

  a_result_matches_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == DRAIN_START |-> result_r.final_codeword == info_r.final_codeword);

  a_word_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r |-> !word_valid_r);

  a_result_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> i_result.count <= CORRECTION_COUNT_W'(CORRECTIONS_MAX));

  a_conflict_is_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && i_result.conflict |-> i_result.failed);

  a_errata_not_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && i_result.errata |-> !i_result.failed);

  a_inside_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == DRAIN_STREAM |-> 12'(base_r) + 12'(info_r.data_bytes) <= 12'(SLOT_BYTES));
`endif

endmodule
