// Input check, per-channel oscillators and complex mixers.
// Every accepted pair of ADC words is mixed down for all sixteen channels in
// eight slot cycles on two lanes (lane 0 channels 0-7, lane 1 channels 8-15).
// Each lane reads and advances its channel's phase accumulator in the slot,
// looks up sine and cosine in the quarter-wave table and multiplies both
// antennas' words by the same exp(-j*phase).

module lrx_tuner
  import lrx_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_adc_valid,
    input  adc_word_t     [NUM_ANTENNAS-1:0] i_adc_i,
    input  adc_word_t     [NUM_ANTENNAS-1:0] i_adc_q,
    input  frontend_cfg_t                    i_cfg,
    output logic                             o_input_overrun,
    output logic          [   NUM_LANES-1:0] o_valid,
    output chan_t                            o_channel      [NUM_LANES],
    output logic          [   NUM_LANES-1:0] o_enable,
    output logic          [   NUM_LANES-1:0] o_restart,
    output logic signed   [ TUNER_OUT_W-1:0] o_i            [NUM_LANES][NUM_ANTENNAS],
    output logic signed   [ TUNER_OUT_W-1:0] o_q            [NUM_LANES][NUM_ANTENNAS]
);

  localparam int SLOT_W = $clog2(LANE_CHANNELS);
  localparam int GAP_W = $clog2(ADC_MIN_SPACING + 1);
  localparam logic [GAP_W-1:0] GAP_READY = GAP_W'(ADC_MIN_SPACING);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(LANE_CHANNELS - 1);
  localparam int TABLE_W = TUNER_LUT_W + 1;
  localparam int PRODUCT_W = ADC_W + TABLE_W;
  localparam int MIX_SHIFT = 17;
  localparam int MIX_W = PRODUCT_W + 1;
  localparam logic signed [MIX_W-1:0] MIX_HALF = MIX_W'(1) <<< (MIX_SHIFT - 1);
  localparam int ANGLE_BITS = 2 + TUNER_LUT_ADDR_W;

  // Input spacing check
  logic [GAP_W-1:0] gap_r;
  logic accept;
  logic overrun_r;

  assign accept = i_adc_valid && (gap_r == GAP_READY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_READY;
      overrun_r <= 1'b0;
    end else begin
      overrun_r <= i_adc_valid && !accept;
      if (accept) begin
        gap_r <= GAP_W'(1);
      end else if (gap_r != GAP_READY) begin
        gap_r <= gap_r + GAP_W'(1);
      end
    end
  end

  assign o_input_overrun = overrun_r;

  // Slot sequencer and held ADC words
  logic slot_active_r;
  logic [SLOT_W-1:0] slot_r;
  adc_word_t adc_i_r[NUM_ANTENNAS];
  adc_word_t adc_q_r[NUM_ANTENNAS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_active_r <= 1'b0;
      slot_r <= '0;
    end else if (accept) begin
      slot_active_r <= 1'b1;
      slot_r <= '0;
    end else if (slot_active_r) begin
      slot_active_r <= (slot_r != LAST_SLOT);
      slot_r <= slot_r + SLOT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        adc_i_r[antenna] <= i_adc_i[antenna];
        adc_q_r[antenna] <= i_adc_q[antenna];
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    chan_t slot_channel;
    logic slot_enable;
    logic [NUM_ANTENNAS-1:0] slot_antenna_enable;
    logic [PHASE_W-1:0] slot_increment;

    logic [PHASE_W-1:0] phase_r[LANE_CHANNELS];
    logic [LANE_CHANNELS-1:0] enabled_r;

    // Stage 1 token after the slot
    logic s1_valid_r;
    chan_t s1_channel_r;
    logic s1_enable_r;
    logic s1_restart_r;
    logic [ANGLE_BITS-1:0] s1_angle_r;
    adc_word_t s1_i_r[NUM_ANTENNAS];
    adc_word_t s1_q_r[NUM_ANTENNAS];

    // Stage 2 table magnitudes
    logic s2_valid_r;
    chan_t s2_channel_r;
    logic s2_enable_r;
    logic s2_restart_r;
    logic [TUNER_LUT_W-1:0] s2_sin_mag_r;
    logic [TUNER_LUT_W-1:0] s2_cos_mag_r;
    logic s2_sin_neg_r;
    logic s2_cos_neg_r;
    adc_word_t s2_i_r[NUM_ANTENNAS];
    adc_word_t s2_q_r[NUM_ANTENNAS];

    // Stage 3 signed sine and cosine
    logic s3_valid_r;
    chan_t s3_channel_r;
    logic s3_enable_r;
    logic s3_restart_r;
    logic signed [TABLE_W-1:0] s3_sin_r;
    logic signed [TABLE_W-1:0] s3_cos_r;
    adc_word_t s3_i_r[NUM_ANTENNAS];
    adc_word_t s3_q_r[NUM_ANTENNAS];

    // Stage 4 products
    logic s4_valid_r;
    chan_t s4_channel_r;
    logic s4_enable_r;
    logic s4_restart_r;
    logic signed [PRODUCT_W-1:0] s4_i_cos_r[NUM_ANTENNAS];
    logic signed [PRODUCT_W-1:0] s4_q_sin_r[NUM_ANTENNAS];
    logic signed [PRODUCT_W-1:0] s4_q_cos_r[NUM_ANTENNAS];
    logic signed [PRODUCT_W-1:0] s4_i_sin_r[NUM_ANTENNAS];

    // Stage 5 mixer output
    logic s5_valid_r;
    chan_t s5_channel_r;
    logic s5_enable_r;
    logic s5_restart_r;
    logic signed [TUNER_OUT_W-1:0] s5_i_r[NUM_ANTENNAS];
    logic signed [TUNER_OUT_W-1:0] s5_q_r[NUM_ANTENNAS];

    assign slot_channel = chan_t'(lane * LANE_CHANNELS) | chan_t'(slot_r);
    assign slot_enable = i_cfg.enable[slot_channel];
    assign slot_increment = i_cfg.phase_increment[slot_channel];

    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_antenna_enable
      assign slot_antenna_enable[antenna] = i_cfg.antenna_enable[antenna][slot_channel];
    end

    // Phase accumulators
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int index = 0; index < LANE_CHANNELS; index++) begin
          phase_r[index] <= '0;
        end
        enabled_r <= '0;
      end else if (slot_active_r) begin
        phase_r[slot_r]   <= slot_enable ? phase_r[slot_r] + slot_increment : '0;
        enabled_r[slot_r] <= slot_enable;
      end
    end

    // Slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_valid_r <= 1'b0;
      end else begin
        s1_valid_r <= slot_active_r;
      end
      s1_channel_r <= slot_channel;
      s1_enable_r  <= slot_enable;
      s1_restart_r <= slot_enable && !enabled_r[slot_r];
      s1_angle_r   <= phase_r[slot_r][PHASE_W-1-:ANGLE_BITS];
      // A disabled antenna mixes zero words, which leave the mixer as exact zeros
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        s1_i_r[antenna] <= slot_antenna_enable[antenna] ? adc_i_r[antenna] : '0;
        s1_q_r[antenna] <= slot_antenna_enable[antenna] ? adc_q_r[antenna] : '0;
      end
    end

    // Quarter-wave lookup
    logic [1:0] quadrant;
    logic [TUNER_LUT_ADDR_W-1:0] table_index;
    logic [TUNER_LUT_ADDR_W-1:0] sin_address;
    logic [TUNER_LUT_ADDR_W-1:0] cos_address;

    assign quadrant = s1_angle_r[ANGLE_BITS-1-:2];
    assign table_index = s1_angle_r[TUNER_LUT_ADDR_W-1:0];
    assign sin_address = quadrant[0] ? ~table_index : table_index;
    assign cos_address = quadrant[0] ? table_index : ~table_index;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s2_valid_r <= 1'b0;
      end else begin
        s2_valid_r <= s1_valid_r;
      end
      s2_channel_r <= s1_channel_r;
      s2_enable_r <= s1_enable_r;
      s2_restart_r <= s1_restart_r;
      s2_sin_mag_r <= lrx_tables_pkg::TUNER_SINE[sin_address];
      s2_cos_mag_r <= lrx_tables_pkg::TUNER_SINE[cos_address];
      s2_sin_neg_r <= quadrant[1];
      s2_cos_neg_r <= quadrant[1] ^ quadrant[0];
      s2_i_r <= s1_i_r;
      s2_q_r <= s1_q_r;
    end

    // Quadrant signs
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s3_valid_r <= 1'b0;
      end else begin
        s3_valid_r <= s2_valid_r;
      end
      s3_channel_r <= s2_channel_r;
      s3_enable_r <= s2_enable_r;
      s3_restart_r <= s2_restart_r;
      s3_sin_r <= s2_sin_neg_r ? -$signed({1'b0, s2_sin_mag_r}) : $signed({1'b0, s2_sin_mag_r});
      s3_cos_r <= s2_cos_neg_r ? -$signed({1'b0, s2_cos_mag_r}) : $signed({1'b0, s2_cos_mag_r});
      s3_i_r <= s2_i_r;
      s3_q_r <= s2_q_r;
    end

    // Products
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s4_valid_r <= 1'b0;
      end else begin
        s4_valid_r <= s3_valid_r;
      end
      s4_channel_r <= s3_channel_r;
      s4_enable_r  <= s3_enable_r;
      s4_restart_r <= s3_restart_r;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        s4_i_cos_r[antenna] <= s3_i_r[antenna] * s3_cos_r;
        s4_q_sin_r[antenna] <= s3_q_r[antenna] * s3_sin_r;
        s4_q_cos_r[antenna] <= s3_q_r[antenna] * s3_cos_r;
        s4_i_sin_r[antenna] <= s3_i_r[antenna] * s3_sin_r;
      end
    end

    // Sums and rounding
    logic signed [MIX_W-1:0] mix_i[NUM_ANTENNAS];
    logic signed [MIX_W-1:0] mix_q[NUM_ANTENNAS];

    always_comb begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        mix_i[antenna] = MIX_W'(s4_i_cos_r[antenna]) + MIX_W'(s4_q_sin_r[antenna]) + MIX_HALF;
        mix_q[antenna] = MIX_W'(s4_q_cos_r[antenna]) - MIX_W'(s4_i_sin_r[antenna]) + MIX_HALF;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s5_valid_r <= 1'b0;
      end else begin
        s5_valid_r <= s4_valid_r;
      end
      s5_channel_r <= s4_channel_r;
      s5_enable_r  <= s4_enable_r;
      s5_restart_r <= s4_restart_r;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        s5_i_r[antenna] <= TUNER_OUT_W'(mix_i[antenna] >>> MIX_SHIFT);
        s5_q_r[antenna] <= TUNER_OUT_W'(mix_q[antenna] >>> MIX_SHIFT);
      end
    end

    assign o_valid[lane] = s5_valid_r;
    assign o_channel[lane] = s5_channel_r;
    assign o_enable[lane] = s5_enable_r;
    assign o_restart[lane] = s5_restart_r;
    assign o_i[lane] = s5_i_r;
    assign o_q[lane] = s5_q_r;

`ifndef SYNTHESIS
    // Token channel matches the lane and its slot
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s1_valid_r |-> s1_channel_r[CHAN_W-1-:CHAN_W-SLOT_W] == (CHAN_W - SLOT_W)'(lane));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s5_valid_r |-> s5_channel_r[CHAN_W-1-:CHAN_W-SLOT_W] == (CHAN_W - SLOT_W)'(lane));

    // Slot words, angle and antenna enables, delayed to the mixer output
    localparam int MIX_DELAY = 5;
    localparam logic [ANGLE_BITS-1:0] QUARTER_TURN = ANGLE_BITS'(1) << (ANGLE_BITS - 2);

    adc_word_t [NUM_ANTENNAS-1:0] word_i_r;
    adc_word_t [NUM_ANTENNAS-1:0] word_q_r;
    adc_word_t slot_i_r[1:MIX_DELAY][NUM_ANTENNAS];
    adc_word_t slot_q_r[1:MIX_DELAY][NUM_ANTENNAS];
    logic [ANGLE_BITS-1:0] slot_angle_r[1:MIX_DELAY];
    logic [NUM_ANTENNAS-1:0] slot_antenna_enable_r[1:MIX_DELAY];

    always_ff @(posedge i_clk) begin
      if (accept) begin
        word_i_r <= i_adc_i;
        word_q_r <= i_adc_q;
      end
      slot_angle_r[1] <= phase_r[slot_r][PHASE_W-1-:ANGLE_BITS];
      slot_antenna_enable_r[1] <= slot_antenna_enable;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        slot_i_r[1][antenna] <= slot_antenna_enable[antenna] ? word_i_r[antenna] : '0;
        slot_q_r[1][antenna] <= slot_antenna_enable[antenna] ? word_q_r[antenna] : '0;
      end
      for (int stage = 2; stage <= MIX_DELAY; stage++) begin
        slot_angle_r[stage] <= slot_angle_r[stage-1];
        slot_antenna_enable_r[stage] <= slot_antenna_enable_r[stage-1];
        slot_i_r[stage] <= slot_i_r[stage-1];
        slot_q_r[stage] <= slot_q_r[stage-1];
      end
    end

    // Table sine over the full turn, cosine taken a quarter turn on
    function automatic longint table_sine(logic [ANGLE_BITS-1:0] angle);
      logic [TUNER_LUT_ADDR_W-1:0] index;
      longint magnitude;
      index = angle[TUNER_LUT_ADDR_W-1:0];
      magnitude = angle[ANGLE_BITS-2] ? longint'(lrx_tables_pkg::TUNER_SINE[~index])
                                      : longint'(lrx_tables_pkg::TUNER_SINE[index]);
      return angle[ANGLE_BITS-1] ? -magnitude : magnitude;
    endfunction

    function automatic longint mixed(longint first, longint second);
      return (first + second + (longint'(1) <<< (MIX_SHIFT - 1))) >>> MIX_SHIFT;
    endfunction

    longint reference_sin;
    longint reference_cos;

    assign reference_sin = table_sine(slot_angle_r[MIX_DELAY]);
    assign reference_cos = table_sine(slot_angle_r[MIX_DELAY] + QUARTER_TURN);

    for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_antenna_check
      // Mixer output never needs saturation
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          s4_valid_r |-> (mix_i[antenna] >>> MIX_SHIFT) ==
                         MIX_W'(TUNER_OUT_W'(mix_i[antenna] >>> MIX_SHIFT)) &&
                         (mix_q[antenna] >>> MIX_SHIFT) ==
                         MIX_W'(TUNER_OUT_W'(mix_q[antenna] >>> MIX_SHIFT)));

      // A disabled antenna is zero at the mixer output
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          s5_valid_r && !slot_antenna_enable_r[MIX_DELAY][antenna] |->
          s5_i_r[antenna] == '0 && s5_q_r[antenna] == '0);

      // Both antennas leave on the token of their own slot: each lane is its
      // own word of that slot mixed with that slot's angle
      longint reference_i;
      longint reference_q;

      assign reference_i = mixed(slot_i_r[MIX_DELAY][antenna] * reference_cos,
                                 slot_q_r[MIX_DELAY][antenna] * reference_sin);
      assign reference_q = mixed(slot_q_r[MIX_DELAY][antenna] * reference_cos,
                                 -(slot_i_r[MIX_DELAY][antenna] * reference_sin));

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          s5_valid_r |-> longint'(s5_i_r[antenna]) == reference_i &&
                         longint'(s5_q_r[antenna]) == reference_q);
    end
`endif
  end

`ifndef SYNTHESIS
  // The eight slots of a word end before the next word is accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !slot_active_r);

  // Accepted words are at least the minimum spacing apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |=> !accept [* ADC_MIN_SPACING - 1]);

  // Overrun pulse follows a dropped valid
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_input_overrun |-> $past(
      i_adc_valid && !accept
  ));
`endif

endmodule
