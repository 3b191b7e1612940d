// Types and constants shared by the payload unit's modules
package lrx_payload_pkg;

  import lrx_pkg::*;

  localparam int HALVES = 2;
  localparam int HALF_BYTES = 256;
  localparam int WORD_BYTES = 32;
  localparam int BEAT_BYTES = AXI_STRB_W;
  localparam int WORDS_PER_HALF = HALF_BYTES / WORD_BYTES;
  localparam int WORD_W = WORD_BYTES * 8;
  localparam int WORD_INDEX_W = $clog2(WORDS_PER_HALF);
  localparam int LANE_W = $clog2(WORD_BYTES);
  localparam int BUFFER_WORDS = NUM_CHANNELS * HALVES * WORDS_PER_HALF;
  localparam int BUFFER_ADDR_W = $clog2(BUFFER_WORDS);
  localparam int HALF_SLOTS = NUM_CHANNELS * HALVES;
  localparam int BYTE_INDEX_W = GF_W;
  localparam int PARTIAL_W = 7;
  localparam int PARTIAL_COUNT_W = 3;
  localparam int SCRAMBLER_W = 15;
  localparam logic [SCRAMBLER_W-1:0] SCRAMBLER_SEED_TOP = 15'h4000;

  // Erasure positions of a job and the correction count of a result
  typedef logic [ERASURE_MAX-1:0][GF_W-1:0] erasure_positions_t;
  typedef logic [CORRECTION_COUNT_W-1:0] correction_count_t;

  // What the drain needs to know about a codeword half
  typedef struct packed {
    logic [CW_INDEX_W-1:0] codeword;
    logic [GF_W-1:0]       data_bytes;
    logic                  final_codeword;
    logic                  keep;
  } half_info_t;

  function automatic logic [BUFFER_ADDR_W-1:0] buffer_address(chan_t channel, logic half,
                                                              logic [WORD_INDEX_W-1:0] word);
    return {channel, half, word};
  endfunction

endpackage
