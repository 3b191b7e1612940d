// Sync word correlator of the frame sync. Each decision's differential phase
// is quantized to 64 directions and the channel's last 16 phases, rotated back
// by the sync word, are summed as unit vectors. The squared magnitude of the
// sum against the threshold marks a candidate. A CORDIC gives the angle of the
// sum for the sector correction, but it runs beside the main path and its
// result comes out 12 cycles after the decision has reached the control stage,
// together with the queue slot that the control stage gave the candidate. The phase history is read and
// written in one stage, so same-channel decisions may come back to back.

module lrx_frame_sync_correlator
  import lrx_pkg::*;
#(
    parameter int SLOT_W = 2,
    parameter int RETRY_SYMBOLS = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_hold,
    input  chan_mask_t                          i_enable,
    input  logic       [   SYNC_MAG_W-1:0]      i_threshold,
    input  logic                                i_valid,
    input  decision_t                           i_decision,
    output logic                                o_valid,
    output decision_t                           o_decision,
    output logic                                o_candidate,
    output logic       [RETRY_SYMBOLS-1:0][3:0] o_weak_position,
    output logic       [RETRY_SYMBOLS-1:0]      o_weak_up,
    input  logic                                i_mark_valid,
    input  chan_t                               i_mark_channel,
    input  logic                                i_angle_wanted,
    input  logic       [       SLOT_W-1:0]      i_angle_slot,
    output logic                                o_angle_valid,
    output chan_t                               o_angle_channel,
    output logic       [       SLOT_W-1:0]      o_angle_slot,
    output logic       [              2:0]      o_sectors,
    output angle_t                              o_frequency
);

  import lrx_tables_pkg::SYNC_WORD;
  import lrx_tables_pkg::GRAY_W;

  localparam int DIRECTION_W = 6;
  localparam int FILL_W = $clog2(SYNC_LEN + 1);
  localparam int TERM_W = 9;
  localparam int QUAD_W = TERM_W + 2;
  localparam int SUM_W = TERM_W + 4;
  localparam int SQUARE_W = 2 * SUM_W;
  localparam int MAGNITUDE_W = SQUARE_W + 1;
  localparam int CORDIC_W = 18;
  localparam int CORDIC_SHIFT = CORDIC_W - SUM_W;
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(SYNC_LEN);
  localparam angle_t PHASE_ROUND = angle_t'(512);
  localparam int HEADER_SYMBOLS = (HEADER_BITS + 2) / 3;
  localparam int RELIABILITY_W = 8;
  localparam int OFFSET_W = ANGLE_W - 3;
  localparam angle_t HALF_SECTOR = angle_t'(4096);

  // Stages after the input register. The header check stage sees the
  // decision at OUTPUT_STAGE and the control stage one stage later. The
  // CORDIC result must be written in time for a header check HEADER_SYMBOLS
  // decisions after the candidate, so one stage ahead of its control stage.
  localparam int CORDIC_LATENCY = ANGLE_W + 2;
  localparam int SUM_STAGE = 4;
  localparam int COMPARE_STAGE = 6;
  localparam int CONTROL_STAGE = SUM_STAGE + CORDIC_LATENCY + 2 - HEADER_SYMBOLS;
  localparam int OUTPUT_STAGE = CONTROL_STAGE - 1;
  localparam int DELAY_STAGES = OUTPUT_STAGE - COMPARE_STAGE;
  localparam int ANGLE_DELAY = SUM_STAGE + CORDIC_LATENCY - CONTROL_STAGE;

  typedef struct packed {
    logic [RETRY_SYMBOLS-1:0][3:0] position;
    logic [RETRY_SYMBOLS-1:0]      up;
  } pick_t;

  typedef struct packed {
    decision_t decision;
    logic      candidate;
    pick_t     weakest;
  } tag_t;

  typedef struct packed {
    chan_t  channel;
    angle_t frequency;
  } angle_tag_t;

  typedef struct packed {
    logic              valid;
    logic              wanted;
    chan_t             channel;
    logic [SLOT_W-1:0] slot;
  } mark_t;

  localparam int TAG_W = $bits(angle_tag_t);

  // Phase history
  logic [DIRECTION_W-1:0] history_r[NUM_CHANNELS][SYNC_LEN-1];
  logic [FILL_W-1:0] fill_r[NUM_CHANNELS];
  logic [FILL_W-1:0] fill_nxt;
  logic [DIRECTION_W-1:0] phase;
  angle_t rounded_phase;
  chan_t channel;

  // Reliability of the newest symbols
  logic [RELIABILITY_W-1:0] reliability_history_r[NUM_CHANNELS][HEADER_SYMBOLS-1];
  chan_mask_t up_history_r[HEADER_SYMBOLS-1];
  logic [OFFSET_W-1:0] offset;
  // The lowest bits are below the reliability step
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OFFSET_W-1:0] edge_distance;
  angle_t sector_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RELIABILITY_W-1:0] reliability;
  logic up;
  logic [HEADER_SYMBOLS-1:0][RELIABILITY_W-1:0] window_reliability;
  logic [HEADER_SYMBOLS-1:0] window_up;
  pick_t weakest;

  // Pipeline
  logic term_valid_r;
  logic [DIRECTION_W-1:0] term_r[SYNC_LEN];
  logic term_eligible_r;
  decision_t term_decision_r;
  logic signed [TERM_W-1:0] term_cos[SYNC_LEN];
  logic signed [TERM_W-1:0] term_sin[SYNC_LEN];
  logic vector_valid_r;
  logic signed [TERM_W-1:0] vector_cos_r[SYNC_LEN];
  logic signed [TERM_W-1:0] vector_sin_r[SYNC_LEN];
  logic vector_eligible_r;
  decision_t vector_decision_r;
  logic quad_valid_r;
  logic signed [QUAD_W-1:0] quad_x_r[4];
  logic signed [QUAD_W-1:0] quad_y_r[4];
  logic quad_eligible_r;
  decision_t quad_decision_r;
  logic sum_valid_r;
  logic signed [SUM_W-1:0] sum_x_r;
  logic signed [SUM_W-1:0] sum_y_r;
  logic sum_eligible_r;
  decision_t sum_decision_r;
  logic square_valid_r;
  logic signed [SQUARE_W-1:0] square_x_r;
  logic signed [SQUARE_W-1:0] square_y_r;
  logic square_eligible_r;
  decision_t square_decision_r;
  logic [MAGNITUDE_W-1:0] magnitude;
  logic [MAGNITUDE_W-1:0] threshold_square_r;
  logic compare_valid_r;
  tag_t compare_tag_r;
  logic delay_valid_r[DELAY_STAGES];
  tag_t delay_tag_r[DELAY_STAGES];
  tag_t out_tag;

  // Angle of the correlation
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  angle_tag_t cordic_tag;
  logic [TAG_W-1:0] cordic_tag_out;
  angle_tag_t angle_tag;
  logic cordic_valid;
  angle_t cordic_angle;
  // Only the sector bits of the rounded angle are used
  /* verilator lint_off UNUSEDSIGNAL */
  angle_t sector_angle;
  /* verilator lint_on UNUSEDSIGNAL */
  mark_t mark_r[ANGLE_DELAY];
  // Magnitude of the CORDIC is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_W:0] cordic_magnitude;
  logic [DIRECTION_W-1:0] phase_low_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Quantized phase
  assign channel = i_decision.channel;
  assign rounded_phase = i_decision.diff_phase + PHASE_ROUND;
  assign phase = rounded_phase[ANGLE_W-1-:DIRECTION_W];
  assign phase_low_unused = DIRECTION_W'(rounded_phase[ANGLE_W-DIRECTION_W-1:0]);

  always_comb begin
    if (i_decision.burst_start) begin
      fill_nxt = '0;
    end else if (fill_r[channel] == FULL_FILL) begin
      fill_nxt = FULL_FILL;
    end else begin
      fill_nxt = fill_r[channel] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        fill_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        if (!i_enable[index]) begin
          fill_r[index] <= '0;
        end else if (!i_hold && i_valid && channel == chan_t'(index)) begin
          fill_r[index] <= fill_nxt;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold && i_valid) begin
      for (int index = 0; index < SYNC_LEN - 2; index++) begin
        history_r[channel][index] <= history_r[channel][index+1];
      end
      history_r[channel][SYNC_LEN-2] <= phase;
    end
  end

  // Distance of the detector's corrected angle from the nearer sector edge,
  // and which neighbour lies behind that edge
  assign sector_offset = i_decision.diff_phase - i_decision.frequency + HALF_SECTOR;
  assign offset = sector_offset[OFFSET_W-1:0];
  assign up = offset[OFFSET_W-1];
  assign edge_distance = up ? -offset : offset;
  assign reliability = edge_distance[OFFSET_W-1] ? '1 : edge_distance[OFFSET_W-2-:RELIABILITY_W];

  always_ff @(posedge i_clk) begin
    if (!i_hold && i_valid) begin
      for (int index = HEADER_SYMBOLS - 2; index > 0; index--) begin
        reliability_history_r[channel][index] <= reliability_history_r[channel][index-1];
        up_history_r[index][channel] <= up_history_r[index-1][channel];
      end
      reliability_history_r[channel][0] <= reliability;
      up_history_r[0][channel] <= up;
    end
  end

  always_comb begin
    window_reliability[0] = reliability;
    window_up[0] = up;
    for (int index = 1; index < HEADER_SYMBOLS; index++) begin
      window_reliability[index] = reliability_history_r[channel][index-1];
      window_up[index] = up_history_r[index-1][channel];
    end
  end

  lrx_frame_sync_weakest #(
      .SYMBOLS      (HEADER_SYMBOLS),
      .PICKS        (RETRY_SYMBOLS),
      .RELIABILITY_W(RELIABILITY_W)
  ) u_weakest (
      .i_clk        (i_clk),
      .i_hold       (i_hold),
      .i_reliability(window_reliability),
      .i_up         (window_up),
      .o_position   (weakest.position),
      .o_up         (weakest.up)
  );

  // Terms: phases rotated back by the sync word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else if (!i_hold) begin
      term_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      for (int index = 0; index < SYNC_LEN - 1; index++) begin
        term_r[index] <= history_r[channel][index] - {SYNC_WORD[index], (DIRECTION_W - GRAY_W)'(0)};
      end
      term_r[SYNC_LEN-1] <= phase - {SYNC_WORD[SYNC_LEN-1], (DIRECTION_W - GRAY_W)'(0)};
      term_eligible_r <= fill_nxt == FULL_FILL;
      term_decision_r <= i_decision;
    end
  end

  // Unit vectors
  for (genvar index = 0; index < SYNC_LEN; index++) begin : gen_term
    lrx_frame_sync_rotor u_rotor (
        .i_index(term_r[index]),
        .o_cos  (term_cos[index]),
        .o_sin  (term_sin[index])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vector_valid_r <= 1'b0;
      quad_valid_r   <= 1'b0;
      sum_valid_r    <= 1'b0;
      square_valid_r <= 1'b0;
    end else if (!i_hold) begin
      vector_valid_r <= term_valid_r;
      quad_valid_r   <= vector_valid_r;
      sum_valid_r    <= quad_valid_r;
      square_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      vector_cos_r      <= term_cos;
      vector_sin_r      <= term_sin;
      vector_eligible_r <= term_eligible_r;
      vector_decision_r <= term_decision_r;
    end
  end

  // Adder tree, 16 to 4 to 1
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      for (int quad = 0; quad < 4; quad++) begin
        quad_x_r[quad] <= QUAD_W'(vector_cos_r[4*quad]) + QUAD_W'(vector_cos_r[4*quad+1]) +
            QUAD_W'(vector_cos_r[4*quad+2]) + QUAD_W'(vector_cos_r[4*quad+3]);
        quad_y_r[quad] <= QUAD_W'(vector_sin_r[4*quad]) + QUAD_W'(vector_sin_r[4*quad+1]) +
            QUAD_W'(vector_sin_r[4*quad+2]) + QUAD_W'(vector_sin_r[4*quad+3]);
      end
      quad_eligible_r <= vector_eligible_r;
      quad_decision_r <= vector_decision_r;
      sum_x_r <= SUM_W'(quad_x_r[0]) + SUM_W'(quad_x_r[1]) + SUM_W'(quad_x_r[2]) +
          SUM_W'(quad_x_r[3]);
      sum_y_r <= SUM_W'(quad_y_r[0]) + SUM_W'(quad_y_r[1]) + SUM_W'(quad_y_r[2]) +
          SUM_W'(quad_y_r[3]);
      sum_eligible_r <= quad_eligible_r;
      sum_decision_r <= quad_decision_r;
    end
  end

  // Squared magnitude against the threshold
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      square_x_r        <= sum_x_r * sum_x_r;
      square_y_r        <= sum_y_r * sum_y_r;
      square_eligible_r <= sum_eligible_r;
      square_decision_r <= sum_decision_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_square_r <= '0;
    end else begin
      threshold_square_r <= (MAGNITUDE_W'(i_threshold) * MAGNITUDE_W'(i_threshold)) << 4;
    end
  end

  assign magnitude = MAGNITUDE_W'(square_x_r) + MAGNITUDE_W'(square_y_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_valid_r <= 1'b0;
    end else if (!i_hold) begin
      compare_valid_r <= square_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      compare_tag_r <= '{
          decision: square_decision_r,
          weakest: weakest,
          candidate: square_eligible_r && magnitude >= threshold_square_r
      };
    end
  end

  // Delay to the control stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < DELAY_STAGES; stage++) begin
        delay_valid_r[stage] <= 1'b0;
      end
    end else if (!i_hold) begin
      delay_valid_r[0] <= compare_valid_r;
      for (int stage = 1; stage < DELAY_STAGES; stage++) begin
        delay_valid_r[stage] <= delay_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      delay_tag_r[0] <= compare_tag_r;
      for (int stage = 1; stage < DELAY_STAGES; stage++) begin
        delay_tag_r[stage] <= delay_tag_r[stage-1];
      end
    end
  end

  assign o_valid         = delay_valid_r[DELAY_STAGES-1];
  assign out_tag         = delay_tag_r[DELAY_STAGES-1];
  assign o_decision      = out_tag.decision;
  assign o_candidate     = out_tag.candidate;
  assign o_weak_position = out_tag.weakest.position;
  assign o_weak_up       = out_tag.weakest.up;

  // Angle of the correlation, straight from the sum
  assign cordic_x        = CORDIC_W'(sum_x_r) <<< CORDIC_SHIFT;
  assign cordic_y        = CORDIC_W'(sum_y_r) <<< CORDIC_SHIFT;
  assign cordic_tag      = '{channel: sum_decision_r.channel, frequency: sum_decision_r.frequency};

  lrx_cordic #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .TAG_W  (TAG_W)
  ) u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hold     (i_hold),
      .i_valid    (sum_valid_r),
      .i_x        (cordic_x),
      .i_y        (cordic_y),
      .i_tag      (cordic_tag),
      .o_valid    (cordic_valid),
      .o_angle    (cordic_angle),
      .o_magnitude(cordic_magnitude),
      .o_tag      (cordic_tag_out)
  );

  assign angle_tag = angle_tag_t'(cordic_tag_out);

  // Queue slot of each decision in the control stage, until its angle arrives
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < ANGLE_DELAY; stage++) begin
        mark_r[stage] <= '0;
      end
    end else if (!i_hold) begin
      mark_r[0] <= '{
          valid: i_mark_valid,
          wanted: i_mark_valid && i_angle_wanted,
          channel: i_mark_channel,
          slot: i_angle_slot
      };
      for (int stage = 1; stage < ANGLE_DELAY; stage++) begin
        mark_r[stage] <= mark_r[stage-1];
      end
    end
  end

  // Sector error of the candidate's frequency estimate
  assign sector_angle    = cordic_angle - angle_tag.frequency + HALF_SECTOR;
  assign o_sectors       = sector_angle[ANGLE_W-1-:3];
  assign o_frequency     = angle_tag.frequency + {o_sectors, (ANGLE_W - 3)'(0)};
  assign o_angle_valid   = mark_r[ANGLE_DELAY-1].wanted;
  assign o_angle_channel = mark_r[ANGLE_DELAY-1].channel;
  assign o_angle_slot    = mark_r[ANGLE_DELAY-1].slot;

  if (DELAY_STAGES < 1 || ANGLE_DELAY > HEADER_SYMBOLS - 2) begin : gen_stage_error
    $error("lrx_frame_sync_correlator: the angle cannot arrive before the check");
  end

`ifndef SYNTHESIS
  for (genvar index = 0; index < NUM_CHANNELS; index++) begin : gen_fill_checks
    fill_range_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r[index] <= FULL_FILL)
    else $error("lrx_frame_sync_correlator: fill count above the window");
  end

  sum_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sum_valid_r |-> sum_x_r <= 13'sd2048 && sum_x_r >= -13'sd2048 &&
                   sum_y_r <= 13'sd2048 && sum_y_r >= -13'sd2048)
  else $error("lrx_frame_sync_correlator: correlation out of range");

  angle_aligned_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cordic_valid == mark_r[ANGLE_DELAY-1].valid &&
                   (!cordic_valid || angle_tag.channel == mark_r[ANGLE_DELAY-1].channel))
  else $error("lrx_frame_sync_correlator: CORDIC result and queue slot out of step");
`endif

endmodule
