// Five-stage CIC decimator by 150 for sixteen channels on the two tuner lanes.
// Tokens run through a chain of ten 52-bit adders (five integrators, then
// five combs), each split into a low and a high half with a registered carry,
// so the halves of consecutive stages are skewed by one cycle. Every token
// carries I and Q of both antennas, whose state sits side by side in per-lane
// register arrays indexed by the channel. Every 150th word is a decimation
// word, and its enabled tokens leave as a burst.

module lrx_cic
  import lrx_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic        [  NUM_LANES-1:0] i_valid,
    input  chan_t                         i_channel  [NUM_LANES],
    input  logic        [  NUM_LANES-1:0] i_enable,
    input  logic        [  NUM_LANES-1:0] i_restart,
    input  logic signed [TUNER_OUT_W-1:0] i_i        [NUM_LANES][NUM_ANTENNAS],
    input  logic signed [TUNER_OUT_W-1:0] i_q        [NUM_LANES][NUM_ANTENNAS],
    output logic        [  NUM_LANES-1:0] o_valid,
    output chan_t                         o_channel  [NUM_LANES],
    output logic        [  NUM_LANES-1:0] o_restart,
    output logic signed [  CIC_OUT_W-1:0] o_i        [NUM_LANES][NUM_ANTENNAS],
    output logic signed [  CIC_OUT_W-1:0] o_q        [NUM_LANES][NUM_ANTENNAS],
    output logic                          o_burst_end
);

  localparam int SLOT_W = $clog2(LANE_CHANNELS);
  localparam int HALF_W = CIC_STATE_W / 2;
  localparam int NUM_ADDERS = 2 * CIC_STAGES;
  localparam int OUT_POS = NUM_ADDERS + 1;
  localparam int OUT_SHIFT = 32;
  localparam int ROUND_W = CIC_STATE_W - OUT_SHIFT + 1;
  localparam int NUM_PARTS = 2 * NUM_ANTENNAS;
  localparam int COUNT_W = $clog2(CIC_DECIM);
  localparam logic [COUNT_W-1:0] LAST_COUNT = COUNT_W'(CIC_DECIM - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(LANE_CHANNELS - 1);

  typedef struct packed {
    logic  valid;
    chan_t channel;
    logic  enable;
    logic  restart;
    logic  decimate;
    logic  fresh;
  } tag_t;

  // Decimation count, advanced by the slot-0 tokens of lane 0
  logic [COUNT_W-1:0] count_r;
  logic decimate_hold_r;
  logic first_slot;
  logic decimate_in;

  assign first_slot  = i_valid[0] && (i_channel[0][SLOT_W-1:0] == '0);
  assign decimate_in = first_slot ? (count_r == LAST_COUNT) : decimate_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      decimate_hold_r <= 1'b0;
    end else if (first_slot) begin
      count_r <= (count_r == LAST_COUNT) ? '0 : count_r + COUNT_W'(1);
      decimate_hold_r <= decimate_in;
    end
  end

  logic [NUM_LANES-1:0] lane_burst_end;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    tag_t tag[OUT_POS+1];
    tag_t tag_eff[OUT_POS];
    tag_t tag_r[1:OUT_POS];
    logic [LANE_CHANNELS-1:0] fresh_r;
    logic [SLOT_W-1:0] fresh_index;

    // Adder state and pipeline halves, part 2a is I and part 2a+1 is Q of antenna a
    logic [NUM_ADDERS:1][NUM_PARTS-1:0][HALF_W-1:0] state_lo;
    logic [NUM_ADDERS:1][NUM_PARTS-1:0][HALF_W-1:0] state_hi;
    logic [HALF_W-1:0] lo_r[1:NUM_ADDERS][NUM_PARTS];
    logic carry_r[1:NUM_ADDERS][NUM_PARTS];
    logic [HALF_W-1:0] hi_r[0:NUM_ADDERS][NUM_PARTS];
    logic [HALF_W-1:0] lo_in[1:NUM_ADDERS][NUM_PARTS];
    logic [HALF_W-1:0] lo_sum[1:NUM_ADDERS][NUM_PARTS];
    logic lo_carry[1:NUM_ADDERS][NUM_PARTS];
    logic [HALF_W-1:0] hi_sum[1:NUM_ADDERS][NUM_PARTS];
    logic [CIC_STATE_W-1:0] input_word[NUM_PARTS];

    // Output stage
    logic out_valid_r;
    chan_t out_channel_r;
    logic out_restart_r;
    logic out_last_r;
    logic signed [CIC_OUT_W-1:0] out_r[NUM_PARTS];

    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_input
      assign input_word[2*antenna]   = CIC_STATE_W'(i_i[lane][antenna]);
      assign input_word[2*antenna+1] = CIC_STATE_W'(i_q[lane][antenna]);
    end

    // Input token
    always_comb begin
      tag[0] = '{
          valid: i_valid[lane],
          channel: i_channel[lane],
          enable: i_enable[lane],
          restart: i_restart[lane],
          decimate: decimate_in,
          fresh: 1'b0
      };
      for (int pos = 1; pos <= OUT_POS; pos++) begin
        tag[pos] = tag_r[pos];
      end
    end

    // Restart flag of the combs, taken where the first comb starts
    assign fresh_index = tag[CIC_STAGES].channel[SLOT_W-1:0];

    always_comb begin
      for (int pos = 0; pos < OUT_POS; pos++) begin
        tag_eff[pos] = tag[pos];
      end
      tag_eff[CIC_STAGES].fresh = fresh_r[fresh_index] || tag[CIC_STAGES].restart;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fresh_r <= '1;
      end else if (tag[CIC_STAGES].valid && tag[CIC_STAGES].enable) begin
        fresh_r[fresh_index] <= tag_eff[CIC_STAGES].fresh && !tag[CIC_STAGES].decimate;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int pos = 1; pos <= OUT_POS; pos++) begin
          tag_r[pos].valid <= 1'b0;
        end
      end else begin
        for (int pos = 1; pos <= OUT_POS; pos++) begin
          tag_r[pos].valid <= tag_eff[pos-1].valid;
        end
      end
      for (int pos = 1; pos <= OUT_POS; pos++) begin
        tag_r[pos].channel <= tag_eff[pos-1].channel;
        tag_r[pos].enable <= tag_eff[pos-1].enable;
        tag_r[pos].restart <= tag_eff[pos-1].restart;
        tag_r[pos].decimate <= tag_eff[pos-1].decimate;
        tag_r[pos].fresh <= tag_eff[pos-1].fresh;
      end
    end

    // Adder chain, low half of stage s at position s-1 and high half at s
    always_comb begin
      for (int stage = 1; stage <= NUM_ADDERS; stage++) begin
        for (int part = 0; part < NUM_PARTS; part++) begin
          logic [HALF_W-1:0] lo_state;
          logic [HALF_W-1:0] hi_state;
          logic lo_clear;
          logic hi_clear;

          lo_in[stage][part] = (stage == 1) ? input_word[part][HALF_W-1:0] : lo_r[stage-1][part];

          if (stage <= CIC_STAGES) begin
            lo_clear = tag[stage-1].restart;
            hi_clear = tag[stage].restart;
          end else begin
            lo_clear = tag_eff[stage-1].fresh;
            hi_clear = tag[stage].fresh;
          end
          lo_state = lo_clear ? '0 : state_lo[stage][part];
          hi_state = hi_clear ? '0 : state_hi[stage][part];

          if (stage <= CIC_STAGES) begin
            {lo_carry[stage][part], lo_sum[stage][part]} =
                {1'b0, lo_in[stage][part]} + {1'b0, lo_state};
            hi_sum[stage][part] = hi_r[stage-1][part] + hi_state + HALF_W'(carry_r[stage][part]);
          end else begin
            {lo_carry[stage][part], lo_sum[stage][part]} =
                {1'b0, lo_in[stage][part]} + {1'b0, ~lo_state} + (HALF_W + 1)'(1);
            hi_sum[stage][part] = hi_r[stage-1][part] + ~hi_state + HALF_W'(carry_r[stage][part]);
          end
        end
      end
    end

    // Adder state, one small register array per stage and half
    for (genvar stage = 1; stage <= NUM_ADDERS; stage++) begin : gen_stage
      localparam bit IS_COMB = stage > CIC_STAGES;

      logic [HALF_W-1:0] lo_state_r[NUM_PARTS][LANE_CHANNELS];
      logic [HALF_W-1:0] hi_state_r[NUM_PARTS][LANE_CHANNELS];
      logic [SLOT_W-1:0] lo_index;
      logic [SLOT_W-1:0] hi_index;
      logic lo_write;
      logic hi_write;

      assign lo_index = tag[stage-1].channel[SLOT_W-1:0];
      assign hi_index = tag[stage].channel[SLOT_W-1:0];
      assign lo_write = tag[stage-1].valid && tag[stage-1].enable &&
          (!IS_COMB || tag[stage-1].decimate);
      assign hi_write = tag[stage].valid && tag[stage].enable && (!IS_COMB || tag[stage].decimate);

      for (genvar part = 0; part < NUM_PARTS; part++) begin : gen_part
        assign state_lo[stage][part] = lo_state_r[part][lo_index];
        assign state_hi[stage][part] = hi_state_r[part][hi_index];

        always_ff @(posedge i_clk) begin
          if (lo_write) begin
            lo_state_r[part][lo_index] <= IS_COMB ? lo_in[stage][part] : lo_sum[stage][part];
          end
          if (hi_write) begin
            hi_state_r[part][hi_index] <= IS_COMB ? hi_r[stage-1][part] : hi_sum[stage][part];
          end
        end
      end
    end

    // Pipeline halves
    always_ff @(posedge i_clk) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        hi_r[0][part] <= input_word[part][CIC_STATE_W-1-:HALF_W];
        for (int stage = 1; stage <= NUM_ADDERS; stage++) begin
          lo_r[stage][part] <= lo_sum[stage][part];
          carry_r[stage][part] <= lo_carry[stage][part];
          hi_r[stage][part] <= hi_sum[stage][part];
        end
      end
    end

    // Output rounding, the kept bits and the rounding bit all sit in the high half
    logic signed [ROUND_W-1:0] rounded[NUM_PARTS];

    always_comb begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        rounded[part] = $signed(hi_r[NUM_ADDERS][part][HALF_W-1-:ROUND_W]) + ROUND_W'(1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r <= 1'b0;
      end else begin
        out_valid_r <= tag[OUT_POS].valid && tag[OUT_POS].enable && tag[OUT_POS].decimate;
      end
      out_channel_r <= tag[OUT_POS].channel;
      out_restart_r <= tag[OUT_POS].fresh;
      for (int part = 0; part < NUM_PARTS; part++) begin
        out_r[part] <= CIC_OUT_W'(rounded[part] >>> 1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_last_r <= 1'b0;
      end else begin
        out_last_r <= tag[OUT_POS].valid && tag[OUT_POS].decimate &&
            (tag[OUT_POS].channel[SLOT_W-1:0] == LAST_SLOT);
      end
    end

    assign lane_burst_end[lane] = out_last_r;

    assign o_valid[lane] = out_valid_r;
    assign o_channel[lane] = out_channel_r;
    assign o_restart[lane] = out_restart_r;
    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_output
      assign o_i[lane][antenna] = out_r[2*antenna];
      assign o_q[lane][antenna] = out_r[2*antenna+1];
    end

`ifndef SYNTHESIS
    // Every token in the chain belongs to this lane
    for (genvar pos = 0; pos <= OUT_POS; pos++) begin : gen_tag_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          tag[pos].valid |-> tag[pos].channel[CHAN_W-1:SLOT_W] == (CHAN_W - SLOT_W)'(lane));
    end

    // Tokens of one channel never overlap in the chain
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        tag[0].valid |-> !tag[1].valid || tag[1].channel != tag[0].channel);

    // The output fits its width after rounding
    for (genvar part = 0; part < NUM_PARTS; part++) begin : gen_range_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          tag[OUT_POS].valid && tag[OUT_POS].enable && tag[OUT_POS].decimate |->
          rounded[part][ROUND_W-1] == rounded[part][ROUND_W-2]);
    end

    // An antenna fed only zeros leaves zeros, whatever the other one carries.
    // The zeros count from its channel's restart, or from a drain: a run of
    // DRAIN_WORDS zero words, the length of the CIC impulse response, flushes
    // any earlier input, such as that of an antenna disabled mid-run. The
    // flags of a token are read at the output before the next token of its
    // channel can enter.
    localparam int DRAIN_WORDS = CIC_STAGES * (CIC_DECIM - 1) + 1;
    localparam int ZERO_COUNT_W = $clog2(DRAIN_WORDS + 1);

    logic [NUM_ANTENNAS-1:0] quiet_r[LANE_CHANNELS];
    logic [ZERO_COUNT_W-1:0] zero_count_r[LANE_CHANNELS][NUM_ANTENNAS];
    logic [SLOT_W-1:0] quiet_index;
    logic [NUM_ANTENNAS-1:0] zero_word;

    assign quiet_index = tag[0].channel[SLOT_W-1:0];

    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_zero_word
      assign zero_word[antenna] = i_i[lane][antenna] == '0 && i_q[lane][antenna] == '0;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int slot = 0; slot < LANE_CHANNELS; slot++) begin
          quiet_r[slot] <= '0;
          for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
            zero_count_r[slot][antenna] <= '0;
          end
        end
      end else if (tag[0].valid && tag[0].enable) begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          quiet_r[quiet_index][antenna] <=
              (tag[0].restart || quiet_r[quiet_index][antenna]) && zero_word[antenna];
          if (!zero_word[antenna]) begin
            zero_count_r[quiet_index][antenna] <= '0;
          end else if (zero_count_r[quiet_index][antenna] != ZERO_COUNT_W'(DRAIN_WORDS)) begin
            zero_count_r[quiet_index][antenna] <= zero_count_r[quiet_index][antenna] + 1'b1;
          end
        end
      end
    end

    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_quiet_check
      logic [SLOT_W-1:0] out_slot;
      logic drained;

      assign out_slot = out_channel_r[SLOT_W-1:0];
      assign drained  = zero_count_r[out_slot][antenna] == ZERO_COUNT_W'(DRAIN_WORDS);

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          out_valid_r && quiet_r[out_slot][antenna] |->
          out_r[2*antenna] == '0 && out_r[2*antenna+1] == '0);

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          out_valid_r && drained |-> out_r[2*antenna] == '0 && out_r[2*antenna+1] == '0);

      cover_antenna_drained :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
          out_valid_r && drained && !quiet_r[out_slot][antenna]);

      // The output keeps only the bits above the rounding point, so a residue
      // below them would pass the checks above. We also check both halves of
      // the last comb's result, each where it is registered.
      logic [SLOT_W-1:0] lo_slot;
      logic [SLOT_W-1:0] hi_slot;
      logic lo_flushed;
      logic hi_flushed;

      assign lo_slot = tag[NUM_ADDERS].channel[SLOT_W-1:0];
      assign hi_slot = tag[OUT_POS].channel[SLOT_W-1:0];
      assign lo_flushed = quiet_r[lo_slot][antenna] ||
          zero_count_r[lo_slot][antenna] == ZERO_COUNT_W'(DRAIN_WORDS);
      assign hi_flushed = quiet_r[hi_slot][antenna] ||
          zero_count_r[hi_slot][antenna] == ZERO_COUNT_W'(DRAIN_WORDS);

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          tag[NUM_ADDERS].valid && tag[NUM_ADDERS].enable && tag[NUM_ADDERS].decimate &&
          lo_flushed |-> lo_r[NUM_ADDERS][2*antenna] == '0 && lo_r[NUM_ADDERS][2*antenna+1] == '0)
      else $error("comb low half not drained, channel %0d", tag[NUM_ADDERS].channel);

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          tag[OUT_POS].valid && tag[OUT_POS].enable && tag[OUT_POS].decimate &&
          hi_flushed |-> hi_r[NUM_ADDERS][2*antenna] == '0 && hi_r[NUM_ADDERS][2*antenna+1] == '0)
      else $error("comb high half not drained, channel %0d", tag[OUT_POS].channel);
    end
`endif
  end

  // Burst end, one cycle after the last output of a decimation word
  logic burst_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_end_r <= 1'b0;
    end else begin
      burst_end_r <= &lane_burst_end;
    end
  end

  assign o_burst_end = burst_end_r;

`ifndef SYNTHESIS
  // Both lanes run in step
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[0] == i_valid[NUM_LANES-1] &&
      (!i_valid[0] || i_channel[0][SLOT_W-1:0] == i_channel[NUM_LANES-1][SLOT_W-1:0]));

  // Slot 0 tokens are the minimum ADC spacing apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first_slot |=> !first_slot [* ADC_MIN_SPACING - 1]);
`endif

endmodule
