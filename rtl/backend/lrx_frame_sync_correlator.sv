// Sync word correlator of the frame sync. Each decision's differential phase
// is rounded to a 10-bit phase, and the channel's last 16 phases are compared
// with the sync word twice: as 64-direction unit vectors, whose summed
// magnitude against the threshold marks a candidate, and as residuals against
// the sent phases, whose sum is the candidate's frame frequency. The phase
// history, the fill count and the symbol counter are read and written in the
// input stage, so same-channel decisions may come back to back, and the stage
// also hands the 14 header phases to the check.

module lrx_frame_sync_correlator
  import lrx_pkg::*;
#(
    parameter int HEADER_SYMBOLS = 14,
    parameter int INDEX_W = 4,
    parameter int FINE_PHASE_W = 10
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_hold,
    input  chan_mask_t                                        i_enable,
    input  logic       [    SYNC_MAG_W-1:0]                   i_threshold,
    input  logic                                              i_valid,
    input  decision_t                                         i_decision,
    output logic       [       INDEX_W-1:0]                   o_header_index,
    output logic       [HEADER_SYMBOLS-1:0][FINE_PHASE_W-1:0] o_header_phases,
    output logic                                              o_valid,
    output decision_t                                         o_decision,
    output logic                                              o_candidate,
    output logic                                              o_strong_sync,
    output angle_t                                            o_frame_frequency,
    output logic       [       INDEX_W-1:0]                   o_index,
    output logic                                              o_header_filled
);

  import lrx_tables_pkg::SYNC_WORD;
  import lrx_tables_pkg::GRAY_W;

  localparam int DIRECTION_W = 6;
  localparam int FILL_W = $clog2(SYNC_LEN + 1);
  localparam int HISTORY_LEN = SYNC_LEN - 1;
  localparam int TERM_W = 9;
  localparam int QUAD_W = TERM_W + 2;
  localparam int SUM_W = TERM_W + 4;
  localparam int SQUARE_W = 2 * SUM_W;
  localparam int MAGNITUDE_W = SQUARE_W + 1;
  localparam int RESIDUAL_QUAD_W = FINE_PHASE_W + 2;
  localparam int RESIDUAL_SUM_W = FINE_PHASE_W + 4;
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(SYNC_LEN);
  localparam int STRONG_THRESHOLD = 384;
  localparam logic [MAGNITUDE_W-1:0] STRONG_SQUARE =
      MAGNITUDE_W'(16 * STRONG_THRESHOLD * STRONG_THRESHOLD);
  localparam logic [FILL_W-1:0] HEADER_FILL = FILL_W'(HEADER_SYMBOLS);
  localparam angle_t PHASE_ROUND = angle_t'(2 ** (ANGLE_W - FINE_PHASE_W - 1));
  localparam logic [FINE_PHASE_W-1:0] DIRECTION_ROUND =
      FINE_PHASE_W'(2 ** (FINE_PHASE_W - DIRECTION_W - 1));

  // What travels with a decision
  typedef struct packed {
    decision_t          decision;
    logic [INDEX_W-1:0] index;
    logic               eligible;
    logic               header_filled;
  } carry_t;

  // Phase history, index 0 the oldest
  logic [FINE_PHASE_W-1:0] history_r[NUM_CHANNELS][HISTORY_LEN];
  logic [FILL_W-1:0] fill_r[NUM_CHANNELS];
  logic [INDEX_W-1:0] index_r[NUM_CHANNELS];
  logic [FILL_W-1:0] fill_nxt;
  logic [INDEX_W-1:0] index_nxt;
  // The low bits are below the 10-bit phase step
  /* verilator lint_off UNUSEDSIGNAL */
  angle_t rounded_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FINE_PHASE_W-1:0] phase;
  logic [SYNC_LEN-1:0][FINE_PHASE_W-1:0] window;
  chan_t channel;
  carry_t carry;

  // Pipeline
  logic term_valid_r;
  logic [DIRECTION_W-1:0] term_r[SYNC_LEN];
  logic signed [FINE_PHASE_W-1:0] residual_r[SYNC_LEN];
  carry_t term_carry_r;
  logic signed [TERM_W-1:0] term_cos[SYNC_LEN];
  logic signed [TERM_W-1:0] term_sin[SYNC_LEN];
  logic vector_valid_r;
  logic signed [TERM_W-1:0] vector_cos_r[SYNC_LEN];
  logic signed [TERM_W-1:0] vector_sin_r[SYNC_LEN];
  logic signed [RESIDUAL_QUAD_W-1:0] residual_quad_r[4];
  carry_t vector_carry_r;
  logic quad_valid_r;
  logic signed [QUAD_W-1:0] quad_x_r[4];
  logic signed [QUAD_W-1:0] quad_y_r[4];
  logic signed [RESIDUAL_SUM_W-1:0] residual_sum_r;
  carry_t quad_carry_r;
  logic sum_valid_r;
  logic signed [SUM_W-1:0] sum_x_r;
  logic signed [SUM_W-1:0] sum_y_r;
  angle_t frame_frequency_r;
  carry_t sum_carry_r;
  logic square_valid_r;
  logic signed [SQUARE_W-1:0] square_x_r;
  logic signed [SQUARE_W-1:0] square_y_r;
  angle_t square_frequency_r;
  carry_t square_carry_r;
  logic [MAGNITUDE_W-1:0] magnitude;
  logic [MAGNITUDE_W-1:0] threshold_square_r;
  logic compare_valid_r;
  logic compare_candidate_r;
  logic compare_strong_sync_r;
  angle_t compare_frequency_r;
  // The fill flag is used up by the threshold
  /* verilator lint_off UNUSEDSIGNAL */
  carry_t compare_carry_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Quantized phase
  assign channel = i_decision.channel;
  assign rounded_phase = i_decision.diff_phase + PHASE_ROUND;
  assign phase = rounded_phase[ANGLE_W-1-:FINE_PHASE_W];

  // The low bits of the rounded phase are below the direction step
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DIRECTION_W-1:0] direction(input logic [FINE_PHASE_W-1:0] value);
    logic [FINE_PHASE_W-1:0] rounded;
    rounded   = value + DIRECTION_ROUND;
    direction = rounded[FINE_PHASE_W-1-:DIRECTION_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill count and symbol counter
  always_comb begin
    if (i_decision.burst_start) begin
      fill_nxt  = '0;
      index_nxt = '0;
    end else begin
      fill_nxt  = (fill_r[channel] == FULL_FILL) ? FULL_FILL : fill_r[channel] + 1'b1;
      index_nxt = index_r[channel] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        fill_r[index]  <= '0;
        index_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        if (!i_enable[index]) begin
          fill_r[index]  <= '0;
          index_r[index] <= '0;
        end else if (!i_hold && i_valid && channel == chan_t'(index)) begin
          fill_r[index]  <= fill_nxt;
          index_r[index] <= index_nxt;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold && i_valid) begin
      for (int index = 0; index < HISTORY_LEN - 1; index++) begin
        history_r[channel][index] <= history_r[channel][index+1];
      end
      history_r[channel][HISTORY_LEN-1] <= phase;
    end
  end

  // Window of the correlation, the header is its newest 14 phases
  always_comb begin
    for (int index = 0; index < HISTORY_LEN; index++) begin
      window[index] = history_r[channel][index];
    end
    window[SYNC_LEN-1] = phase;
  end

  assign o_header_phases = window[SYNC_LEN-1:SYNC_LEN-HEADER_SYMBOLS];
  assign o_header_index = index_nxt;

  assign carry = '{
          decision: i_decision,
          index: index_nxt,
          eligible: fill_nxt == FULL_FILL,
          header_filled: fill_nxt >= HEADER_FILL
      };

  // Terms and residuals: phases rotated back by the sync word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
    end else if (!i_hold) begin
      term_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      for (int index = 0; index < SYNC_LEN; index++) begin
        term_r[index] <= direction(window[index]) - {SYNC_WORD[index], (DIRECTION_W - GRAY_W)'(0)};
        residual_r[index] <= window[index] - {SYNC_WORD[index], (FINE_PHASE_W - GRAY_W)'(0)};
      end
      term_carry_r <= carry;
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
      vector_cos_r <= term_cos;
      vector_sin_r <= term_sin;
      for (int quad = 0; quad < 4; quad++) begin
        residual_quad_r[quad] <= RESIDUAL_QUAD_W'(residual_r[4*quad]) +
            RESIDUAL_QUAD_W'(residual_r[4*quad+1]) + RESIDUAL_QUAD_W'(residual_r[4*quad+2]) +
            RESIDUAL_QUAD_W'(residual_r[4*quad+3]);
      end
      vector_carry_r <= term_carry_r;
    end
  end

  // Adder trees, 16 to 4 to 1
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      for (int quad = 0; quad < 4; quad++) begin
        quad_x_r[quad] <= QUAD_W'(vector_cos_r[4*quad]) + QUAD_W'(vector_cos_r[4*quad+1]) +
            QUAD_W'(vector_cos_r[4*quad+2]) + QUAD_W'(vector_cos_r[4*quad+3]);
        quad_y_r[quad] <= QUAD_W'(vector_sin_r[4*quad]) + QUAD_W'(vector_sin_r[4*quad+1]) +
            QUAD_W'(vector_sin_r[4*quad+2]) + QUAD_W'(vector_sin_r[4*quad+3]);
      end
      residual_sum_r <= RESIDUAL_SUM_W'(residual_quad_r[0]) +
          RESIDUAL_SUM_W'(residual_quad_r[1]) + RESIDUAL_SUM_W'(residual_quad_r[2]) +
          RESIDUAL_SUM_W'(residual_quad_r[3]);
      quad_carry_r <= vector_carry_r;
      sum_x_r <= SUM_W'(quad_x_r[0]) + SUM_W'(quad_x_r[1]) + SUM_W'(quad_x_r[2]) +
          SUM_W'(quad_x_r[3]);
      sum_y_r <= SUM_W'(quad_y_r[0]) + SUM_W'(quad_y_r[1]) + SUM_W'(quad_y_r[2]) +
          SUM_W'(quad_y_r[3]);
      frame_frequency_r <= {residual_sum_r, 2'b00};
      sum_carry_r <= quad_carry_r;
    end
  end

  // Squared magnitude against the threshold
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      square_x_r         <= sum_x_r * sum_x_r;
      square_y_r         <= sum_y_r * sum_y_r;
      square_frequency_r <= frame_frequency_r;
      square_carry_r     <= sum_carry_r;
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
      compare_candidate_r   <= square_carry_r.eligible && magnitude >= threshold_square_r;
      compare_strong_sync_r <= magnitude >= STRONG_SQUARE;
      compare_frequency_r   <= square_frequency_r;
      compare_carry_r       <= square_carry_r;
    end
  end

  assign o_valid           = compare_valid_r;
  assign o_decision        = compare_carry_r.decision;
  assign o_candidate       = compare_candidate_r;
  assign o_strong_sync     = compare_strong_sync_r;
  assign o_frame_frequency = compare_frequency_r;
  assign o_index           = compare_carry_r.index;
  assign o_header_filled   = compare_carry_r.header_filled;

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
`endif

endmodule
