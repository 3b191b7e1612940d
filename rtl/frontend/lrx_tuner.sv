// Input check, per-channel oscillators and complex mixers.
// Every accepted ADC word is mixed down for all sixteen channels in eight slot
// cycles on two lanes (lane 0 channels 0-7, lane 1 channels 8-15). Each lane
// reads and advances its channel's phase accumulator in the slot, looks up sine
// and cosine in the quarter-wave table and multiplies by exp(-j*phase).

module lrx_tuner
  import lrx_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_adc_valid,
    input  logic signed   [      ADC_W-1:0] i_adc_i,
    input  logic signed   [      ADC_W-1:0] i_adc_q,
    input  frontend_cfg_t                   i_cfg,
    output logic                            o_input_overrun,
    output logic          [  NUM_LANES-1:0] o_valid,
    output chan_t                           o_channel      [NUM_LANES],
    output logic          [  NUM_LANES-1:0] o_enable,
    output logic          [  NUM_LANES-1:0] o_restart,
    output logic signed   [TUNER_OUT_W-1:0] o_i            [NUM_LANES],
    output logic signed   [TUNER_OUT_W-1:0] o_q            [NUM_LANES]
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

  // Slot sequencer and held ADC word
  logic slot_active_r;
  logic [SLOT_W-1:0] slot_r;
  logic signed [ADC_W-1:0] adc_i_r;
  logic signed [ADC_W-1:0] adc_q_r;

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
      adc_i_r <= i_adc_i;
      adc_q_r <= i_adc_q;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_lane
    chan_t slot_channel;
    logic slot_enable;
    logic [PHASE_W-1:0] slot_increment;

    logic [PHASE_W-1:0] phase_r[LANE_CHANNELS];
    logic [LANE_CHANNELS-1:0] enabled_r;

    // Stage 1 token after the slot
    logic s1_valid_r;
    chan_t s1_channel_r;
    logic s1_enable_r;
    logic s1_restart_r;
    logic [ANGLE_BITS-1:0] s1_angle_r;
    logic signed [ADC_W-1:0] s1_i_r;
    logic signed [ADC_W-1:0] s1_q_r;

    // Stage 2 table magnitudes
    logic s2_valid_r;
    chan_t s2_channel_r;
    logic s2_enable_r;
    logic s2_restart_r;
    logic [TUNER_LUT_W-1:0] s2_sin_mag_r;
    logic [TUNER_LUT_W-1:0] s2_cos_mag_r;
    logic s2_sin_neg_r;
    logic s2_cos_neg_r;
    logic signed [ADC_W-1:0] s2_i_r;
    logic signed [ADC_W-1:0] s2_q_r;

    // Stage 3 signed sine and cosine
    logic s3_valid_r;
    chan_t s3_channel_r;
    logic s3_enable_r;
    logic s3_restart_r;
    logic signed [TABLE_W-1:0] s3_sin_r;
    logic signed [TABLE_W-1:0] s3_cos_r;
    logic signed [ADC_W-1:0] s3_i_r;
    logic signed [ADC_W-1:0] s3_q_r;

    // Stage 4 products
    logic s4_valid_r;
    chan_t s4_channel_r;
    logic s4_enable_r;
    logic s4_restart_r;
    logic signed [PRODUCT_W-1:0] s4_i_cos_r;
    logic signed [PRODUCT_W-1:0] s4_q_sin_r;
    logic signed [PRODUCT_W-1:0] s4_q_cos_r;
    logic signed [PRODUCT_W-1:0] s4_i_sin_r;

    // Stage 5 mixer output
    logic s5_valid_r;
    chan_t s5_channel_r;
    logic s5_enable_r;
    logic s5_restart_r;
    logic signed [TUNER_OUT_W-1:0] s5_i_r;
    logic signed [TUNER_OUT_W-1:0] s5_q_r;

    assign slot_channel = chan_t'(lane * LANE_CHANNELS) | chan_t'(slot_r);
    assign slot_enable = i_cfg.enable[slot_channel];
    assign slot_increment = i_cfg.phase_increment[slot_channel];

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
      s1_enable_r <= slot_enable;
      s1_restart_r <= slot_enable && !enabled_r[slot_r];
      s1_angle_r <= phase_r[slot_r][PHASE_W-1-:ANGLE_BITS];
      s1_i_r <= adc_i_r;
      s1_q_r <= adc_q_r;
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
      s4_i_cos_r   <= s3_i_r * s3_cos_r;
      s4_q_sin_r   <= s3_q_r * s3_sin_r;
      s4_q_cos_r   <= s3_q_r * s3_cos_r;
      s4_i_sin_r   <= s3_i_r * s3_sin_r;
    end

    // Sums and rounding
    logic signed [MIX_W-1:0] mix_i;
    logic signed [MIX_W-1:0] mix_q;

    assign mix_i = MIX_W'(s4_i_cos_r) + MIX_W'(s4_q_sin_r) + MIX_HALF;
    assign mix_q = MIX_W'(s4_q_cos_r) - MIX_W'(s4_i_sin_r) + MIX_HALF;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s5_valid_r <= 1'b0;
      end else begin
        s5_valid_r <= s4_valid_r;
      end
      s5_channel_r <= s4_channel_r;
      s5_enable_r <= s4_enable_r;
      s5_restart_r <= s4_restart_r;
      s5_i_r <= TUNER_OUT_W'(mix_i >>> MIX_SHIFT);
      s5_q_r <= TUNER_OUT_W'(mix_q >>> MIX_SHIFT);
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

    // Mixer output never needs saturation
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s4_valid_r |-> (mix_i >>> MIX_SHIFT) == MIX_W'(TUNER_OUT_W'(mix_i >>> MIX_SHIFT)) &&
                       (mix_q >>> MIX_SHIFT) == MIX_W'(TUNER_OUT_W'(mix_q >>> MIX_SHIFT)));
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
