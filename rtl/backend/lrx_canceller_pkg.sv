// Types and widths shared by the interference canceller's modules
package lrx_canceller_pkg;

  import lrx_pkg::*;

  // Symbol ring: slot q[5:2] of the nominal position q
  localparam int SLOT_W = $clog2(CANCEL_SLOTS);
  localparam int SLOT_LSB = $clog2(SAMPLES_PER_SYMBOL);
  localparam int RING_DEPTH = NUM_CHANNELS * CANCEL_SLOTS;
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  typedef logic [SLOT_W-1:0] slot_t;

  // Slots that a window of CANCEL_TAPS positions can touch
  localparam int WINDOW_SLOTS = (CANCEL_TAPS - 1) / SAMPLES_PER_SYMBOL + 2;
  localparam int CANDIDATES = (WINDOW_SLOTS < CANCEL_SLOTS) ? WINDOW_SLOTS : CANCEL_SLOTS;
  localparam int CANDIDATE_W = $clog2(CANDIDATES);
  typedef logic [CANDIDATE_W-1:0] candidate_t;
  typedef sym_lane_t [NUM_ANTENNAS-1:0] sym_lanes_t;

  typedef struct packed {
    period_t    position;
    period_t    ready;
    logic       squelch;
    sym_lanes_t lane;
  } ring_entry_t;

  // Taps, both antennas of one tap index in one word
  localparam int TAP_INDEX_W = $clog2(CANCEL_TAPS);
  localparam int TAP_DEPTH = NUM_CHANNELS * CANCEL_TAPS;
  localparam int TAP_ADDR_W = $clog2(TAP_DEPTH);
  typedef logic [TAP_INDEX_W-1:0] tap_index_t;
  typedef logic [TAP_ADDR_W-1:0] tap_address_t;
  typedef logic signed [CANCEL_TAP_W-1:0] tap_part_t;

  typedef struct packed {
    tap_part_t re;
    tap_part_t im;
  } tap_t;

  typedef tap_t [NUM_ANTENNAS-1:0] tap_word_t;

  // Delay line, a power of two of periods per channel
  localparam int DELAY_DEPTH = 2 ** $clog2(CANCEL_DELAY);
  localparam int DELAY_POS_W = $clog2(DELAY_DEPTH);
  localparam int FILL_W = $clog2(CANCEL_DELAY + 1);

  // Phase difference, advanced by the ADC words of a period
  localparam int PERIOD_WORDS = CIC_DECIM * CF_DECIM;
  localparam int ROTATION_W = TUNER_LUT_W + 1;
  typedef logic signed [ROTATION_W-1:0] rotation_t;

  // Leakage and error in the source frame
  localparam int LEAKAGE_W = 21;
  localparam int REMOVED_W = 16;
  localparam int ERROR_W = 24;
  localparam int ROTATION_SHIFT = 15;
  localparam int LEAK_SHIFT = CANCEL_TAP_FRAC - CANCEL_LEAK_GUARD;
  localparam int OPERAND_W = (CANCEL_TAP_W - CANCEL_LEAK_GUARD > ERROR_W)
                             ? CANCEL_TAP_W - CANCEL_LEAK_GUARD : ERROR_W;

  // Update normalization 2*emax + step
  localparam int NORM_W = $clog2(2 * (2 ** EXP_W - 1) + 2 ** CANCEL_STEP_W);
  typedef logic [NORM_W-1:0] norm_t;

  // Rise detector, log power with 4 fraction bits
  localparam int RISE_FRAC_W = 4;
  localparam int RISE_W = POWER_W + RISE_FRAC_W;
  localparam int RISE_COUNT_W = $clog2(CANCEL_RISE_WARMUP + 1);
  localparam int RISE_HOLD_W = $clog2(CANCEL_RISE_HOLD + 1);

  // A period lies in or after another when it is less than half the range on
  function automatic logic period_due(period_t now, period_t due);
    period_t distance;
    distance = now - due;
    return !distance[PERIOD_W-1];
  endfunction

endpackage
