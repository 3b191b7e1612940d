// Erasure candidates of the payload unit. Each channel keeps the erasure
// settings of its frame, the least reliability seen so far in its partial
// byte and the sorted list of the least reliable bytes of the codeword being
// written. The state is read and written in the token stage beside the
// writer's syndromes, so back-to-back tokens of one channel chain exactly.

module lrx_payload_erasure
  import lrx_pkg::*;
  import lrx_payload_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_frame_take,
    input  logic                                     i_erasure_enable,
    input  reliability_t                             i_erasure_threshold,
    input  erasure_count_t                           i_erasure_max,
    input  logic                                     i_fire,
    input  chan_t                                    i_channel,
    input  logic                                     i_open,
    input  logic                                     i_abort,
    input  logic                                     i_active,
    input  logic               [                1:0] i_bit_count,
    input  reliability_t       [                2:0] i_reliability,
    input  logic               [PARTIAL_COUNT_W-1:0] i_partial_bits,
    input  logic               [   BYTE_INDEX_W-1:0] i_byte_index,
    input  logic                                     i_codeword_end,
    input  logic                                     i_push_job,
    output logic                                     o_byte_done,
    output logic                                     o_job_enable,
    output erasure_count_t                           o_job_count,
    output erasure_positions_t                       o_job_position
);

  localparam int BITS_PER_BYTE = 8;
  localparam int TOKEN_BITS = 3;

  typedef struct packed {
    logic           enable;
    reliability_t   threshold;
    erasure_count_t limit;
  } settings_t;

  typedef struct packed {
    logic [BYTE_INDEX_W-1:0] position;
    reliability_t            reliability;
  } candidate_t;

  typedef struct packed {
    erasure_count_t               count;
    candidate_t [ERASURE_MAX-1:0] entry;
  } candidate_list_t;

  typedef struct packed {
    settings_t       settings;
    reliability_t    partial_min;
    candidate_list_t list;
  } erasure_channel_t;

  // Settings taken with the token
  settings_t        token_settings_r;
  settings_t        offered;

  // Per-channel state
  erasure_channel_t channel_r        [NUM_CHANNELS];
  erasure_channel_t current;
  erasure_channel_t updated;

  // Byte reliability and insertion
  reliability_t     byte_min;
  reliability_t     rest_min;
  logic             insert;
  candidate_list_t  inserted;

  function automatic erasure_count_t clamp_limit(erasure_count_t limit);
    if (limit == '0) return erasure_count_t'(1);
    if (limit > erasure_count_t'(ERASURE_MAX)) return erasure_count_t'(ERASURE_MAX);
    return limit;
  endfunction

  function automatic reliability_t min_reliability(reliability_t first, reliability_t second);
    return (second < first) ? second : first;
  endfunction

  // Settings of a FRAME_OPEN as it is taken at the input
  always_comb begin
    offered.enable = i_erasure_enable;
    offered.threshold = i_erasure_threshold;
    offered.limit = clamp_limit(i_erasure_max);
  end

  always_ff @(posedge i_clk) begin
    if (i_frame_take) begin
      token_settings_r <= offered;
    end
  end

  assign current = channel_r[i_channel];

  // Bits go to the partial byte until it completes, the rest start the next
  // one. The first bit of a token is its highest one, bits[bit_count-1].
  always_comb begin
    logic [PARTIAL_COUNT_W:0] count;
    byte_min = current.partial_min;
    rest_min = reliability_t'(REL_MAX);
    o_byte_done = 1'b0;
    count = {1'b0, i_partial_bits};
    for (int position = TOKEN_BITS - 1; position >= 0; position--) begin
      if (position < int'(i_bit_count)) begin
        if (o_byte_done) begin
          rest_min = min_reliability(rest_min, i_reliability[position]);
        end else begin
          byte_min = min_reliability(byte_min, i_reliability[position]);
        end
        count = count + 1'b1;
        if (count == (PARTIAL_COUNT_W + 1)'(BITS_PER_BYTE)) begin
          o_byte_done = 1'b1;
        end
      end
    end
  end

  // Compare and insert. Entries no more reliable than the byte stay ahead of
  // it, the byte takes the first other slot and the rest move down one.
  always_comb begin
    logic           [ERASURE_MAX-1:0] ahead;
    erasure_count_t                   length;
    candidate_t                       fresh;

    insert = o_byte_done && current.settings.enable && (byte_min < current.settings.threshold);
    fresh.position = i_byte_index;
    fresh.reliability = byte_min;

    for (int slot = 0; slot < ERASURE_MAX; slot++) begin
      ahead[slot] = (erasure_count_t'(slot) < current.list.count)
          && (current.list.entry[slot].reliability <= byte_min);
    end

    length = (current.list.count < current.settings.limit) ? current.list.count + 1'b1
        : current.settings.limit;

    inserted.count = insert ? length : current.list.count;
    for (int slot = 0; slot < ERASURE_MAX; slot++) begin
      if (!insert || ahead[slot]) begin
        inserted.entry[slot] = current.list.entry[slot];
      end else if (slot == 0 || ahead[slot-1]) begin
        inserted.entry[slot] = fresh;
      end else begin
        inserted.entry[slot] = current.list.entry[slot-1];
      end
      if (erasure_count_t'(slot) >= inserted.count) begin
        inserted.entry[slot] = '0;
      end
    end
  end

  // Job fields of the codeword that this byte completes
  assign o_job_enable = current.settings.enable;
  assign o_job_count  = inserted.count;
  for (genvar slot = 0; slot < ERASURE_MAX; slot++) begin : gen_job_position
    assign o_job_position[slot] = inserted.entry[slot].position;
  end

  // Next state of the token's channel
  always_comb begin
    updated = current;
    if (i_open) begin
      updated.settings = token_settings_r;
      updated.partial_min = reliability_t'(REL_MAX);
      updated.list = '0;
    end
    if (i_abort) begin
      updated.partial_min = reliability_t'(REL_MAX);
      updated.list = '0;
    end
    if (i_active) begin
      updated.partial_min = o_byte_done ? rest_min : byte_min;
      updated.list = i_codeword_end ? '0 : inserted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        channel_r[channel].settings.enable <= 1'b0;
        channel_r[channel].settings.threshold <= '0;
        channel_r[channel].settings.limit <= erasure_count_t'(1);
        channel_r[channel].list.count <= '0;
      end
    end else if (i_fire) begin
      channel_r[i_channel] <= updated;
    end
  end

`ifndef SYNTHESIS
  function automatic logic list_sorted(candidate_list_t list);
    logic sorted;
    sorted = 1'b1;
    for (int slot = 1; slot < ERASURE_MAX; slot++) begin
      if (erasure_count_t'(slot) < list.count) begin
        if (list.entry[slot-1].reliability > list.entry[slot].reliability) sorted = 1'b0;
        if (list.entry[slot-1].reliability == list.entry[slot].reliability
            && list.entry[slot-1].position >= list.entry[slot].position) begin
          sorted = 1'b0;
        end
      end
    end
    return sorted;
  endfunction

  function automatic logic unused_zero(candidate_list_t list);
    logic zero;
    zero = 1'b1;
    for (int slot = 0; slot < ERASURE_MAX; slot++) begin
      if (erasure_count_t'(slot) >= list.count && list.entry[slot] != '0) zero = 1'b0;
    end
    return zero;
  endfunction

  a_max_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_take |-> i_erasure_max != '0 && i_erasure_max <= erasure_count_t'(ERASURE_MAX));

  a_limit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fire |-> current.settings.limit != '0
      && current.settings.limit <= erasure_count_t'(ERASURE_MAX));

  logic current_sorted;
  logic inserted_sorted;
  logic inserted_clean;

  assign current_sorted  = list_sorted(current.list);
  assign inserted_sorted = list_sorted(inserted);
  assign inserted_clean  = unused_zero(inserted);

  a_list_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fire |-> current_sorted && inserted_sorted);

  a_list_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fire |-> current.list.count <= current.settings.limit
      && inserted.count <= current.settings.limit);

  a_unused_slots_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire |-> inserted_clean);

  a_list_empty_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fire && !current.settings.enable |-> current.list.count == '0);

  a_byte_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fire && i_active |-> (32'(i_partial_bits) + 32'(i_bit_count) >= BITS_PER_BYTE) == o_byte_done);

  settings_t [NUM_CHANNELS-1:0] settings_of;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_settings_held
    assign settings_of[channel] = channel_r[channel].settings;

    a_settings_held_in_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_fire && i_open && i_channel == chan_t'(channel)) |=> $stable(
        settings_of[channel]
    ));
  end

  cover_erasure_list_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire && i_active && i_codeword_end && i_push_job && current.settings.enable
      && inserted.count == current.settings.limit);
`endif

endmodule
