// Differential D8PSK detector with an eighth-power frequency estimate. Each
// antenna's symbol is multiplied by the conjugate of that antenna's previous
// symbol, and the products of the antennas in the burst's mask are aligned to
// a common scale and summed before a first CORDIC gives the differential
// angle. Eight times that angle feeds a 32-symbol window of unit vectors per
// channel, and a second CORDIC on the window sum gives the estimate, which is
// unwrapped and subtracted from the next symbol's angle before the sector
// decision. Every per-channel state is read and written in one stage, so
// same-channel symbols may come back to back.

module lrx_detector
  import lrx_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  chan_mask_t i_enable,
    input  logic       i_valid,
    input  symbol_t    i_symbol,
    output logic       o_ready,
    output logic       o_valid,
    output decision_t  o_decision,
    input  logic       i_ready
);

  import lrx_tables_pkg::SECTOR_TO_GRAY;

  localparam int PRODUCT_W = 2 * SYM_W + 1;
  localparam int COMBINED_W = PRODUCT_W + 1;
  localparam int CORDIC_W = 18;
  localparam int WINDOW = 32;
  localparam int WINDOW_W = $clog2(WINDOW);
  localparam int FILL_W = $clog2(WINDOW + 1);
  localparam int ROTOR_INDEX_W = 6;
  localparam int ROTOR_W = 12;
  localparam int SUM_W = ROTOR_W + WINDOW_W;
  localparam int SECTOR_W = 3;
  localparam int BRANCH_W = ANGLE_W - SECTOR_W;
  // Product scale e + eref - shift, offset by WEIGHT_CAP so that it is never negative
  localparam int SCALE_MAX = 2 * (2 ** EXP_W - 1) + WEIGHT_CAP;
  localparam int SCALE_W = $clog2(SCALE_MAX + 1);
  localparam sym_lane_t REFERENCE_LANE = '{exponent: '0, i: SYM_W'(16384), q: '0};
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(WINDOW);
  localparam int OFFSET_W = ANGLE_W - SECTOR_W;
  localparam int STEP_W = OFFSET_W - 1 - MARGIN_STEP_LOG2;
  localparam angle_t HALF_SECTOR = angle_t'(4096);
  localparam angle_t ROTOR_ROUND = angle_t'(64);

  // Fields that ride along with a symbol
  typedef struct packed {
    chan_t                     channel;
    logic                      burst_start;
    period_t                   period;
    timing_t                   timing;
    power_t [NUM_ANTENNAS-1:0] power;
    weights_t                  weights;
  } side_t;

  typedef struct packed {
    side_t  side;
    angle_t theta;
  } window_tag_t;

  localparam int SIDE_W = $bits(side_t);
  localparam int WINDOW_TAG_W = $bits(window_tag_t);

  logic hold;
  logic accept;

  // Input register
  logic in_valid_r;
  symbol_t in_symbol_r;

  // The canceller takes these fields at this unit's input handshake
  logic unused_canceller_fields;
  assign unused_canceller_fields = ^{in_symbol_r.slip, in_symbol_r.ready, in_symbol_r.replay,
                                     in_symbol_r.squelch};

  // Reference selection, one word of both lanes per channel
  sym_lane_t [NUM_ANTENNAS-1:0] previous_r[NUM_CHANNELS];
  chan_mask_t stored_r;
  logic reference_valid_r;
  sym_lane_t [NUM_ANTENNAS-1:0] symbol_lane_r;
  sym_lane_t [NUM_ANTENNAS-1:0] reference_lane_r;
  side_t reference_side_r;

  // Products and their scales
  logic product_valid_r;
  logic signed [2*SYM_W-1:0] product_ii_r[NUM_ANTENNAS];
  logic signed [2*SYM_W-1:0] product_qq_r[NUM_ANTENNAS];
  logic signed [2*SYM_W-1:0] product_qi_r[NUM_ANTENNAS];
  logic signed [2*SYM_W-1:0] product_iq_r[NUM_ANTENNAS];
  logic [SCALE_W-1:0] product_scale_r[NUM_ANTENNAS];
  side_t product_side_r;

  // Per-antenna sums and alignment distances
  logic [SCALE_W-1:0] top_scale;
  logic sum_valid_r;
  logic signed [PRODUCT_W-1:0] z_i_r[NUM_ANTENNAS];
  logic signed [PRODUCT_W-1:0] z_q_r[NUM_ANTENNAS];
  logic [SCALE_W-1:0] align_r[NUM_ANTENNAS];
  side_t z_side_r;

  // Aligned products and their sum
  logic aligned_valid_r;
  logic signed [PRODUCT_W-1:0] aligned_i_r[NUM_ANTENNAS];
  logic signed [PRODUCT_W-1:0] aligned_q_r[NUM_ANTENNAS];
  side_t aligned_side_r;
  logic signed [COMBINED_W-1:0] combined_i;
  logic signed [COMBINED_W-1:0] combined_q;
  logic combined_valid_r;
  logic signed [COMBINED_W-1:0] combined_i_r;
  logic signed [COMBINED_W-1:0] combined_q_r;
  side_t combined_side_r;

  // Differential angle
  logic scaled_z_valid;
  logic signed [CORDIC_W-1:0] scaled_z_x;
  logic signed [CORDIC_W-1:0] scaled_z_y;
  logic [SIDE_W-1:0] scaled_z_tag;
  logic theta_valid;
  angle_t theta;
  logic [SIDE_W-1:0] theta_tag;
  side_t theta_side;

  // Window history and sums
  logic [ROTOR_INDEX_W-1:0] history_r[NUM_CHANNELS][WINDOW];
  logic [WINDOW_W-1:0] position_r[NUM_CHANNELS];
  logic [FILL_W-1:0] fill_r[NUM_CHANNELS];
  logic signed [SUM_W-1:0] sum_x_r[NUM_CHANNELS];
  logic signed [SUM_W-1:0] sum_y_r[NUM_CHANNELS];
  logic [ROTOR_INDEX_W-1:0] rotor_index;
  logic rotor_valid_r;
  logic [ROTOR_INDEX_W-1:0] rotor_new_r;
  logic [ROTOR_INDEX_W-1:0] rotor_old_r;
  logic rotor_add_r;
  logic rotor_subtract_r;
  window_tag_t rotor_tag_r;
  logic signed [ROTOR_W-1:0] new_cos;
  logic signed [ROTOR_W-1:0] new_sin;
  logic signed [ROTOR_W-1:0] old_cos;
  logic signed [ROTOR_W-1:0] old_sin;
  logic term_valid_r;
  logic signed [ROTOR_W:0] term_x_r;
  logic signed [ROTOR_W:0] term_y_r;
  logic term_clear_r;
  window_tag_t term_tag_r;
  chan_t term_channel;
  logic signed [SUM_W-1:0] window_x_nxt;
  logic signed [SUM_W-1:0] window_y_nxt;
  logic window_valid_r;
  logic signed [SUM_W-1:0] window_x_r;
  logic signed [SUM_W-1:0] window_y_r;
  window_tag_t window_tag_r;

  // Estimate angle
  logic scaled_w_valid;
  logic signed [CORDIC_W-1:0] scaled_w_x;
  logic signed [CORDIC_W-1:0] scaled_w_y;
  logic [WINDOW_TAG_W-1:0] scaled_w_tag;
  logic psi_valid;
  angle_t psi;
  // Magnitudes are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_W:0] theta_magnitude;
  logic [CORDIC_W:0] psi_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WINDOW_TAG_W-1:0] psi_tag;
  window_tag_t estimate_tag;

  // Unwrapping and decision
  angle_t estimate_r[NUM_CHANNELS];
  angle_t raw_estimate;
  angle_t previous_estimate;
  logic signed [BRANCH_W-1:0] branch_step;
  angle_t unwrapped_estimate;
  angle_t corrected;
  angle_t sector_angle;
  logic [SECTOR_W-1:0] sector;
  logic [OFFSET_W-1:0] sector_offset;
  logic edge_up;
  logic [STEP_W-1:0] offset_steps;
  reliability_t margin;
  decision_t decision_nxt;
  logic out_taken;
  logic out_valid_r;
  decision_t out_decision_r;
  logic skid_valid_r;
  decision_t skid_decision_r;

  // Handshake
  assign hold    = skid_valid_r;
  assign o_ready = !hold;
  assign accept  = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (!hold) begin
      in_valid_r <= accept && i_enable[i_symbol.channel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_symbol_r <= i_symbol;
    end
  end

  // Reference selection and previous-symbol store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          stored_r[channel] <= 1'b0;
        end else if (!hold && in_valid_r && in_symbol_r.channel == chan_t'(channel)) begin
          stored_r[channel] <= 1'b1;
        end
      end
    end
  end

  // Every lane is stored, in the mask or not, so an antenna that joins at the
  // next burst start has its own previous symbol
  always_ff @(posedge i_clk) begin
    if (!hold && in_valid_r) begin
      previous_r[in_symbol_r.channel] <= in_symbol_r.lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reference_valid_r <= 1'b0;
    end else if (!hold) begin
      reference_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      symbol_lane_r <= in_symbol_r.lane;
      if (in_symbol_r.burst_start || !stored_r[in_symbol_r.channel]) begin
        reference_lane_r <= {NUM_ANTENNAS{REFERENCE_LANE}};
      end else begin
        reference_lane_r <= previous_r[in_symbol_r.channel];
      end
      reference_side_r <= '{
          channel: in_symbol_r.channel,
          burst_start: in_symbol_r.burst_start,
          period: in_symbol_r.period,
          timing: in_symbol_r.timing,
          power: in_symbol_r.power,
          weights: in_symbol_r.weights
      };
    end
  end

  // Differential products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r  <= 1'b0;
      sum_valid_r      <= 1'b0;
      aligned_valid_r  <= 1'b0;
      combined_valid_r <= 1'b0;
    end else if (!hold) begin
      product_valid_r  <= reference_valid_r;
      sum_valid_r      <= product_valid_r;
      aligned_valid_r  <= sum_valid_r;
      combined_valid_r <= aligned_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        product_ii_r[antenna] <= symbol_lane_r[antenna].i * reference_lane_r[antenna].i;
        product_qq_r[antenna] <= symbol_lane_r[antenna].q * reference_lane_r[antenna].q;
        product_qi_r[antenna] <= symbol_lane_r[antenna].q * reference_lane_r[antenna].i;
        product_iq_r[antenna] <= symbol_lane_r[antenna].i * reference_lane_r[antenna].q;
        product_scale_r[antenna] <= SCALE_W'(symbol_lane_r[antenna].exponent) +
            SCALE_W'(reference_lane_r[antenna].exponent) + SCALE_W'(WEIGHT_CAP) -
            ((reference_side_r.weights.shifted == 1'(antenna)) ?
            SCALE_W'(reference_side_r.weights.shift) : '0);
      end
      product_side_r <= reference_side_r;
    end
  end

  // Largest scale among the antennas in the mask
  always_comb begin
    top_scale = '0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      if (product_side_r.weights.mask[antenna] && product_scale_r[antenna] > top_scale) begin
        top_scale = product_scale_r[antenna];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        z_i_r[antenna]   <= PRODUCT_W'(product_ii_r[antenna]) + PRODUCT_W'(product_qq_r[antenna]);
        z_q_r[antenna]   <= PRODUCT_W'(product_qi_r[antenna]) - PRODUCT_W'(product_iq_r[antenna]);
        align_r[antenna] <= top_scale - product_scale_r[antenna];
      end
      z_side_r <= product_side_r;
    end
  end

  // Alignment to the largest scale, antennas outside the mask add zero
  always_ff @(posedge i_clk) begin
    if (!hold) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        if (z_side_r.weights.mask[antenna]) begin
          aligned_i_r[antenna] <= z_i_r[antenna] >>> align_r[antenna];
          aligned_q_r[antenna] <= z_q_r[antenna] >>> align_r[antenna];
        end else begin
          aligned_i_r[antenna] <= '0;
          aligned_q_r[antenna] <= '0;
        end
      end
      aligned_side_r <= z_side_r;
    end
  end

  // Combined product
  always_comb begin
    combined_i = '0;
    combined_q = '0;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      combined_i = combined_i + COMBINED_W'(aligned_i_r[antenna]);
      combined_q = combined_q + COMBINED_W'(aligned_q_r[antenna]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      combined_i_r    <= combined_i;
      combined_q_r    <= combined_q;
      combined_side_r <= aligned_side_r;
    end
  end

  lrx_detector_scale #(
      .IN_W (COMBINED_W),
      .OUT_W(CORDIC_W),
      .TAG_W(SIDE_W)
  ) u_scale_product (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hold (hold),
      .i_valid(combined_valid_r),
      .i_x    (combined_i_r),
      .i_y    (combined_q_r),
      .i_tag  (combined_side_r),
      .o_valid(scaled_z_valid),
      .o_x    (scaled_z_x),
      .o_y    (scaled_z_y),
      .o_tag  (scaled_z_tag)
  );

  lrx_cordic #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .TAG_W  (SIDE_W)
  ) u_cordic_product (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hold     (hold),
      .i_valid    (scaled_z_valid),
      .i_x        (scaled_z_x),
      .i_y        (scaled_z_y),
      .i_tag      (scaled_z_tag),
      .o_valid    (theta_valid),
      .o_angle    (theta),
      .o_magnitude(theta_magnitude),
      .o_tag      (theta_tag)
  );

  assign theta_side  = side_t'(theta_tag);

  // Rotor index and window history
  assign rotor_index = ROTOR_INDEX_W'((theta + ROTOR_ROUND) >>> 7);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        position_r[channel] <= '0;
        fill_r[channel]     <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          position_r[channel] <= '0;
          fill_r[channel]     <= '0;
        end else if (!hold && theta_valid && theta_side.channel == chan_t'(channel)) begin
          if (theta_side.burst_start) begin
            position_r[channel] <= '0;
            fill_r[channel]     <= '0;
          end else begin
            position_r[channel] <= position_r[channel] + 1'b1;
            if (fill_r[channel] != FULL_FILL) begin
              fill_r[channel] <= fill_r[channel] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold && theta_valid && !theta_side.burst_start) begin
      history_r[theta_side.channel][position_r[theta_side.channel]] <= rotor_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotor_valid_r <= 1'b0;
    end else if (!hold) begin
      rotor_valid_r <= theta_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      rotor_new_r      <= rotor_index;
      rotor_old_r      <= history_r[theta_side.channel][position_r[theta_side.channel]];
      rotor_add_r      <= !theta_side.burst_start;
      rotor_subtract_r <= !theta_side.burst_start && fill_r[theta_side.channel] == FULL_FILL;
      rotor_tag_r      <= '{side: theta_side, theta: theta};
    end
  end

  // Unit vectors of the incoming and outgoing terms
  lrx_detector_rotor u_rotor_new (
      .i_index(rotor_new_r),
      .o_cos  (new_cos),
      .o_sin  (new_sin)
  );

  lrx_detector_rotor u_rotor_old (
      .i_index(rotor_old_r),
      .o_cos  (old_cos),
      .o_sin  (old_sin)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else if (!hold) begin
      term_valid_r <= rotor_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      term_x_r <= (rotor_add_r ? (ROTOR_W + 1)'(new_cos) : '0) -
                  (rotor_subtract_r ? (ROTOR_W + 1)'(old_cos) : '0);
      term_y_r <= (rotor_add_r ? (ROTOR_W + 1)'(new_sin) : '0) -
                  (rotor_subtract_r ? (ROTOR_W + 1)'(old_sin) : '0);
      term_clear_r <= !rotor_add_r;
      term_tag_r <= rotor_tag_r;
    end
  end

  // Window sums
  assign term_channel = term_tag_r.side.channel;
  assign window_x_nxt = term_clear_r ? '0 : sum_x_r[term_channel] + SUM_W'(term_x_r);
  assign window_y_nxt = term_clear_r ? '0 : sum_y_r[term_channel] + SUM_W'(term_y_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        sum_x_r[channel] <= '0;
        sum_y_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          sum_x_r[channel] <= '0;
          sum_y_r[channel] <= '0;
        end else if (!hold && term_valid_r && term_channel == chan_t'(channel)) begin
          sum_x_r[channel] <= window_x_nxt;
          sum_y_r[channel] <= window_y_nxt;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_valid_r <= 1'b0;
    end else if (!hold) begin
      window_valid_r <= term_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      window_x_r   <= window_x_nxt;
      window_y_r   <= window_y_nxt;
      window_tag_r <= term_tag_r;
    end
  end

  lrx_detector_scale #(
      .IN_W (SUM_W),
      .OUT_W(CORDIC_W),
      .TAG_W(WINDOW_TAG_W)
  ) u_scale_window (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hold (hold),
      .i_valid(window_valid_r),
      .i_x    (window_x_r),
      .i_y    (window_y_r),
      .i_tag  (window_tag_r),
      .o_valid(scaled_w_valid),
      .o_x    (scaled_w_x),
      .o_y    (scaled_w_y),
      .o_tag  (scaled_w_tag)
  );

  lrx_cordic #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .TAG_W  (WINDOW_TAG_W)
  ) u_cordic_window (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hold     (hold),
      .i_valid    (scaled_w_valid),
      .i_x        (scaled_w_x),
      .i_y        (scaled_w_y),
      .i_tag      (scaled_w_tag),
      .o_valid    (psi_valid),
      .o_angle    (psi),
      .o_magnitude(psi_magnitude),
      .o_tag      (psi_tag)
  );

  assign estimate_tag = window_tag_t'(psi_tag);

  // Unwrapping onto the branch nearest the previous estimate
  assign raw_estimate = psi >>> SECTOR_W;
  assign previous_estimate = estimate_tag.side.burst_start ? '0 :
                             estimate_r[estimate_tag.side.channel];
  assign branch_step = BRANCH_W'(raw_estimate - previous_estimate);
  assign unwrapped_estimate = previous_estimate + ANGLE_W'(branch_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        estimate_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          estimate_r[channel] <= '0;
        end else if (!hold && psi_valid && estimate_tag.side.channel == chan_t'(channel)) begin
          estimate_r[channel] <= estimate_tag.side.burst_start ? '0 : unwrapped_estimate;
        end
      end
    end
  end

  // Sector decision with the estimate from before the symbol
  assign corrected = estimate_tag.theta - previous_estimate;
  assign sector_angle = corrected + HALF_SECTOR;
  assign sector = sector_angle[ANGLE_W-1-:SECTOR_W];

  // Margin to the nearer sector edge in steps of 256. Above the centre the
  // distance 8192 - o is taken from the step bits of o and a zero test of the
  // bits below, which keeps the carry chain out of the decision path.
  assign sector_offset = sector_angle[OFFSET_W-1:0];
  assign edge_up = sector_offset[OFFSET_W-1];
  assign offset_steps = sector_offset[OFFSET_W-2-:STEP_W];

  always_comb begin
    if (!edge_up) begin
      margin = offset_steps;
    end else if (sector_offset[MARGIN_STEP_LOG2-1:0] != '0 || offset_steps == '0) begin
      margin = ~offset_steps;
    end else begin
      margin = -offset_steps;
    end
  end

  assign decision_nxt = '{
          channel: estimate_tag.side.channel,
          burst_start: estimate_tag.side.burst_start,
          period: estimate_tag.side.period,
          bits: SECTOR_TO_GRAY[sector],
          margin: margin,
          margin_up: edge_up,
          diff_phase: estimate_tag.theta,
          frequency: previous_estimate,
          timing: estimate_tag.side.timing,
          power: estimate_tag.side.power,
          weights: estimate_tag.side.weights
      };

  // Output register with a skid slot, so the hold never depends on i_ready
  assign out_taken = out_valid_r && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else if (skid_valid_r) begin
      if (out_taken) begin
        skid_valid_r <= 1'b0;
      end
    end else if (!out_valid_r || out_taken) begin
      out_valid_r <= psi_valid;
    end else begin
      skid_valid_r <= psi_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (skid_valid_r) begin
      if (out_taken) begin
        out_decision_r <= skid_decision_r;
      end
    end else if (!out_valid_r || out_taken) begin
      out_decision_r <= decision_nxt;
    end else begin
      skid_decision_r <= decision_nxt;
    end
  end

  assign o_valid    = out_valid_r;
  assign o_decision = out_decision_r;

`ifndef SYNTHESIS
  valid_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_valid
  ) && !$isunknown(
      o_ready
  ))
  else $error("lrx_detector: handshake unknown");

  skid_only_when_stalled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("lrx_detector: skid slot used with the output empty");

  output_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_decision
  ))
  else $error("lrx_detector: decision changed while stalled");

  decision_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      o_decision.bits
  ) && !$isunknown(
      o_decision.frequency
  ) && !$isunknown(
      o_decision.channel
  ))
  else $error("lrx_detector: decision unknown");

  // Margin by the rule itself, from the distance to the nearer edge
  int edge_distance;
  int expected_margin;

  always_comb begin
    edge_distance = edge_up ? (1 << OFFSET_W) - int'(sector_offset) : int'(sector_offset);
    expected_margin = (edge_distance >> MARGIN_STEP_LOG2) > REL_MAX ? REL_MAX :
        edge_distance >> MARGIN_STEP_LOG2;
  end

  margin_rule_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   psi_valid |-> int'(margin) == expected_margin &&
                   edge_distance <= (1 << (OFFSET_W - 1)))
  else $error("lrx_detector: margin %0d for an edge distance of %0d", margin, edge_distance);

  margin_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      o_decision.margin
  ) && !$isunknown(
      o_decision.margin_up
  ))
  else $error("lrx_detector: margin unknown");

  margin_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> $stable(
      o_decision.margin
  ) && $stable(
      o_decision.margin_up
  ))
  else $error("lrx_detector: margin changed while stalled");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel_checks
    fill_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r[channel] <= FULL_FILL)
    else $error("lrx_detector: fill count above the window");

    position_follows_fill_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     fill_r[channel] != FULL_FILL |->
                     FILL_W'(position_r[channel]) == fill_r[channel])
    else $error("lrx_detector: history position lost");
  end

  // Weights of each channel's latest burst start
  weights_t   burst_weights_r[NUM_CHANNELS];
  chan_mask_t burst_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_seen_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          burst_seen_r[channel] <= 1'b0;
        end else if (!hold && in_valid_r && in_symbol_r.burst_start &&
                     in_symbol_r.channel == chan_t'(channel)) begin
          burst_seen_r[channel] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hold && in_valid_r && in_symbol_r.burst_start) begin
      burst_weights_r[in_symbol_r.channel] <= in_symbol_r.weights;
    end
  end

  weights_fixed_in_burst_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid_r && !in_symbol_r.burst_start && burst_seen_r[in_symbol_r.channel]
                   |-> in_symbol_r.weights == burst_weights_r[in_symbol_r.channel])
  else $error("lrx_detector: weights changed inside a burst");

  mask_not_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid_r |-> in_symbol_r.weights.mask != '0)
  else $error("lrx_detector: symbol with no antenna in its mask");

  shift_needs_both_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid_r && in_symbol_r.weights.shift != '0 |->
                   in_symbol_r.weights.mask == '1)
  else $error("lrx_detector: weight shift with a single antenna");

  // Scale t_a = e_a + eref_a - shift_a of each antenna's product from the
  // symbol and reference lanes, and the products one stage on
  int expected_scale_r[2][NUM_ANTENNAS];
  logic signed [PRODUCT_W-1:0] z_i_delayed_r[NUM_ANTENNAS];
  logic signed [PRODUCT_W-1:0] z_q_delayed_r[NUM_ANTENNAS];

  always_ff @(posedge i_clk) begin
    if (!hold) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        expected_scale_r[0][antenna] <= int'(symbol_lane_r[antenna].exponent) +
            int'(reference_lane_r[antenna].exponent) -
            (reference_side_r.weights.shifted == 1'(antenna) ?
             int'(reference_side_r.weights.shift) : 0);
        expected_scale_r[1][antenna] <= expected_scale_r[0][antenna];
      end
      z_i_delayed_r <= z_i_r;
      z_q_delayed_r <= z_q_r;
    end
  end

  // Largest scale T among the antennas in the mask, at the sum stage
  int expected_top_scale;

  always_comb begin
    expected_top_scale = -WEIGHT_CAP - 1;
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      if (z_side_r.weights.mask[antenna] && expected_scale_r[1][antenna] > expected_top_scale) begin
        expected_top_scale = expected_scale_r[1][antenna];
      end
    end
  end

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_antenna_checks
    localparam int OTHER = NUM_ANTENNAS - 1 - antenna;

    // With this antenna out of the mask the combined product is the other
    // antenna's own product, which its alignment must leave unshifted
    excluded_antenna_adds_zero_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     aligned_valid_r && !aligned_side_r.weights.mask[antenna] &&
                     aligned_side_r.weights.mask[OTHER] |->
                     combined_i == COMBINED_W'(z_i_delayed_r[OTHER]) &&
                     combined_q == COMBINED_W'(z_q_delayed_r[OTHER]))
    else $error("lrx_detector: antenna outside the mask added to the product");

    // The alignment is T - t_a, within the range 0 to 21 of the scales -7 to 14
    align_in_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     sum_valid_r && z_side_r.weights.mask[antenna] |->
                     int'(align_r[antenna]) == expected_top_scale - expected_scale_r[1][antenna] &&
                     int'(align_r[antenna]) <= 2 * (2 ** EXP_W - 1) + WEIGHT_CAP)
    else $error("lrx_detector: alignment shift out of range");
  end

  cover_antennas_aligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  sum_valid_r && z_side_r.weights.mask == '1 &&
                  align_r[ANTENNA_A] != align_r[ANTENNA_B]);

  // Inside the back end the frame sync never holds long enough to stall the
  // symbol stream, so this handshake is reached where a test stalls the
  // decisions itself
  cover_symbol_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_ready);

  // Input hold against the output stall. The skid slot fills only behind a
  // decision that was not taken, so the input never waits longer than the
  // output has waited up to the cycle before.
  int unsigned input_held_r;
  int unsigned output_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_held_r  <= 0;
      output_held_r <= 0;
    end else begin
      input_held_r  <= (i_valid && !o_ready) ? input_held_r + 1 : 0;
      output_held_r <= (o_valid && !i_ready) ? output_held_r + 1 : 0;
    end
  end

  input_hold_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !o_ready |-> input_held_r < output_held_r)
  else
    $error(
        "lrx_detector: input held for %0d cycles after an output stall of %0d",
        input_held_r + 1,
        output_held_r
    );
`endif

endmodule
