// Phase difference of every victim and the rotation it gives. In the second
// cycle of a compute the victim's phase difference is taken, or zero when the
// compute clears the taps, and it advances by 600 times the difference of the
// two phase increments one cycle later. The rotation is looked up in the
// tuner's quarter-wave table, the sine and then the cosine through one lookup,
// and holds from the sixth cycle until the next compute.

module lrx_canceller_phase
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  chan_mask_t i_restart,
    input  chan_mask_t i_keep,
    input  logic       i_valid,
    input  chan_t      i_channel,
    input  logic       i_clear,
    input  phase_t     i_difference,
    output rotation_t  o_cos,
    output rotation_t  o_sin
);

  localparam int ANGLE_BITS = 2 + TUNER_LUT_ADDR_W;

  // Phase difference, advanced after the compute takes it
  phase_t phase_r[NUM_CHANNELS];
  phase_t used_r;
  phase_t delta_r;
  logic advance_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      advance_r <= 1'b0;
    end else begin
      advance_r <= i_valid;
    end
    if (i_valid) begin
      used_r  <= i_clear ? '0 : phase_r[i_channel];
      delta_r <= PHASE_W'(i_difference * PERIOD_WORDS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        phase_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (i_restart[channel]) begin
          phase_r[channel] <= '0;
        end else if (advance_r && i_keep[channel] && i_channel == chan_t'(channel)) begin
          phase_r[channel] <= used_r + delta_r;
        end
      end
    end
  end

  // Sine then cosine through one table lookup
  logic [ANGLE_BITS-1:0] angle;
  logic [1:0] quadrant;
  logic [TUNER_LUT_ADDR_W-1:0] angle_index;
  logic [TUNER_LUT_ADDR_W-1:0] table_address;
  logic cos_step_r;
  logic sign_step_r;
  logic [TUNER_LUT_W-1:0] sin_magnitude_r;
  logic [TUNER_LUT_W-1:0] cos_magnitude_r;

  assign angle = used_r[PHASE_W-1-:ANGLE_BITS];
  assign quadrant = angle[ANGLE_BITS-1-:2];
  assign angle_index = angle[TUNER_LUT_ADDR_W-1:0];

  always_comb begin
    if (cos_step_r) begin
      table_address = quadrant[0] ? angle_index : ~angle_index;
    end else begin
      table_address = quadrant[0] ? ~angle_index : angle_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cos_step_r  <= 1'b0;
      sign_step_r <= 1'b0;
    end else begin
      cos_step_r  <= advance_r;
      sign_step_r <= cos_step_r;
    end
    if (advance_r) begin
      sin_magnitude_r <= lrx_tables_pkg::TUNER_SINE[table_address];
    end
    if (cos_step_r) begin
      cos_magnitude_r <= lrx_tables_pkg::TUNER_SINE[table_address];
    end
  end

  // Quadrant signs
  always_ff @(posedge i_clk) begin
    if (sign_step_r) begin
      o_sin <= quadrant[1] ? -$signed({1'b0, sin_magnitude_r}) : $signed({1'b0, sin_magnitude_r});
      o_cos <= (quadrant[1] ^ quadrant[0]) ? -$signed(
          {1'b0, cos_magnitude_r}
      ) : $signed(
          {1'b0, cos_magnitude_r}
      );
    end
  end

`ifndef SYNTHESIS
  // Table sine over the full turn, cosine a quarter turn on
  localparam logic [ANGLE_BITS-1:0] QUARTER_TURN = ANGLE_BITS'(1) << (ANGLE_BITS - 2);

  function automatic rotation_t table_sine(logic [ANGLE_BITS-1:0] value);
    logic [TUNER_LUT_ADDR_W-1:0] index;
    rotation_t magnitude;
    index = value[TUNER_LUT_ADDR_W-1:0];
    magnitude = value[ANGLE_BITS-2] ? rotation_t'(lrx_tables_pkg::TUNER_SINE[~index])
                                    : rotation_t'(lrx_tables_pkg::TUNER_SINE[index]);
    return value[ANGLE_BITS-1] ? -magnitude : magnitude;
  endfunction

  logic rotation_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotation_valid_r <= 1'b0;
    end else begin
      rotation_valid_r <= sign_step_r;
    end
  end

  rotation_table_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rotation_valid_r |-> o_sin == table_sine(
      angle
  ) && o_cos == table_sine(
      angle + QUARTER_TURN
  ))
  else $error("lrx_canceller_phase: rotation differs from the table at angle %0d", angle);

  // The advance follows its compute, also in the first cycle after reset
  advance_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance_r |-> $past(i_valid && i_rst_n))
  else $error("lrx_canceller_phase: phase advanced without a compute");

  // Computes of the phase are far enough apart that each finds the last one done
  spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> !advance_r && !cos_step_r && !sign_step_r)
  else $error("lrx_canceller_phase: compute started while the lookup runs");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel_check
    restart_clear_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_restart[channel] |=> phase_r[channel] == '0)
    else $error("lrx_canceller_phase: phase of channel %0d kept over its enable", channel);
  end
`endif

endmodule
