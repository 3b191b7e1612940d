// Shared widths, token formats and configuration types of lappet-rx
package lrx_pkg;

  // Channels
  localparam int NUM_CHANNELS = 16;
  localparam int CHAN_W = 4;
  localparam int NUM_LANES = 2;
  localparam int LANE_CHANNELS = NUM_CHANNELS / NUM_LANES;
  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [NUM_CHANNELS-1:0] chan_mask_t;

  // Antennas, lane 0 is antenna A and lane 1 antenna B
  localparam int NUM_ANTENNAS = 2;
  localparam int ANTENNA_A = 0;
  localparam int ANTENNA_B = 1;
  typedef logic [NUM_ANTENNAS-1:0] antenna_mask_t;

  // ADC input
  localparam int ADC_W = 16;
  localparam int ADC_MIN_SPACING = 14;
  typedef logic signed [ADC_W-1:0] adc_word_t;

  // Tuner
  localparam int PHASE_W = 32;
  localparam int TUNER_LUT_ADDR_W = 10;
  localparam int TUNER_LUT_W = 16;
  localparam int TUNER_OUT_W = 15;
  typedef logic [PHASE_W-1:0] phase_t;

  // CIC decimator
  localparam int CIC_STAGES = 5;
  localparam int CIC_DECIM = 150;
  localparam int CIC_STATE_W = 52;
  localparam int CIC_OUT_W = 19;

  // Channel filter and block normalization
  localparam int CF_TAPS = 96;
  localparam int CF_DECIM = 4;
  localparam int CF_COEF_W = 18;
  localparam int CF_MANT_W = 12;
  localparam int CF_BLOCK = 16;
  localparam int EXP_W = 3;
  typedef logic [EXP_W-1:0] exponent_t;

  // Sample period index, also the station-time ring index
  localparam int PERIOD_W = 8;
  typedef logic [PERIOD_W-1:0] period_t;

  // Matched filter
  localparam int MF_TAPS = 33;
  localparam int MF_COEF_W = 16;
  localparam int MF_MANT_W = 16;
  localparam int SAMPLES_PER_SYMBOL = 4;

  // Channel-filter boundary: closest spacing of two samples, any channels
  localparam int BOUNDARY_MIN_SPACING = 40;

  // Estimates carried to the record
  localparam int ANGLE_W = 16;
  localparam int TIMING_W = 16;
  localparam int POWER_W = 16;
  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic [TIMING_W-1:0] timing_t;
  typedef logic [POWER_W-1:0] power_t;

  // Diversity weights, fixed for a burst at its start
  localparam int WEIGHT_SHIFT_W = 3;
  localparam int WEIGHT_CAP = 7;
  localparam int FLOOR_MIN = 256;
  localparam int FLOOR_WARMUP = 128;
  localparam int LOG_POWER_MAX = 11775;

  typedef struct packed {
    antenna_mask_t             mask;
    logic                      shifted;
    logic [WEIGHT_SHIFT_W-1:0] shift;
  } weights_t;

  // Running symbol power: 4 fraction bits, time constant 2**POWER_AVG_SHIFT symbols
  localparam int POWER_FRAC_W = 4;
  localparam int POWER_AVG_SHIFT = 2;

  // Interpolated symbol
  localparam int SYM_W = 16;
  localparam int SLIP_W = 8;

  // Adjacent-channel interference canceller
  localparam int CANCEL_TAPS = 48;
  localparam int CANCEL_LEAD = 40;
  localparam int CANCEL_DELAY = 48;
  localparam int CANCEL_SLOTS = 16;
  localparam int CANCEL_READY_LAG = 4;
  localparam int CANCEL_REPLAY_WAIT = 8;
  localparam int CANCEL_TAP_W = 32;
  localparam int CANCEL_TAP_FRAC = 36;
  localparam int CANCEL_LEAK_GUARD = 8;
  localparam int CANCEL_NORM_UP = 6;
  localparam int CANCEL_RISE_DELTA = 768;
  localparam int CANCEL_RISE_HOLD = 80;
  localparam int CANCEL_RISE_WARMUP = 64;
  localparam int CANCEL_ACQUIRE_HOLD = 16;
  localparam int CANCEL_RING_AGE = 64;
  localparam int CANCEL_STEP_W = 5;
  typedef logic [CANCEL_STEP_W-1:0] cancel_step_t;

  // Frame format
  localparam int SYNC_LEN = 16;
  localparam int RAMP_LEN = 4;
  localparam int HEADER_BITS = 40;
  localparam int LENGTH_W = 12;
  localparam int TYPE_W = 4;
  localparam int SEQ_W = 8;
  localparam int CRC_W = 16;
  localparam int MAX_FRAME_BYTES = 2000;
  localparam int MIN_FRAME_BYTES = 1;
  localparam int SYNC_MAG_W = 9;
  localparam int SEARCH_LEN_W = 8;

  // Reed-Solomon
  localparam int RS_N = 255;
  localparam int RS_K = 249;
  localparam int RS_PARITY = RS_N - RS_K;
  localparam int RS_T = 3;
  localparam int MAX_CODEWORDS = 9;
  localparam int GF_W = 8;
  localparam int CW_INDEX_W = 4;
  localparam int JOB_QUEUE_DEPTH = 16;
  typedef logic [GF_W-1:0] gf_t;

  // Symbol and bit reliability: margin to the nearer sector edge, 256 angle units a step
  localparam int REL_W = 4;
  localparam int REL_MAX = (1 << REL_W) - 1;
  localparam int MARGIN_STEP_LOG2 = 8;
  typedef logic [REL_W-1:0] reliability_t;

  // Erasure candidates of a codeword and the corrections of a result. At
  // least one syndrome is always kept as a check, so five slots are enough.
  localparam int ERASURE_MAX = 5;
  localparam int ERASURE_COUNT_W = 3;
  localparam int CORRECTIONS_MAX = RS_PARITY - 1;
  localparam int CORRECTION_COUNT_W = 3;
  typedef logic [ERASURE_COUNT_W-1:0] erasure_count_t;

  // Host ring and record
  localparam int TIME_W = 64;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_MAX_BEATS = 17;
  localparam int AXI_MAX_OUTSTANDING = 4;
  localparam int SLOT_BYTES = 2048;
  localparam int SLOT_OFFSET_W = 11;
  localparam int RECORD_HEADER_BYTES = 32;
  localparam int RING_INDEX_W = 16;
  localparam int RING_LOG2_W = 4;
  localparam int MAX_RING_LOG2 = 8;
  localparam int RECORD_SEQ_W = 32;
  typedef logic [RING_INDEX_W-1:0] ring_index_t;

  // APB
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Front end to back end sample at the channel-filter boundary
  typedef struct packed {
    exponent_t                   exponent;
    logic signed [CF_MANT_W-1:0] i;
    logic signed [CF_MANT_W-1:0] q;
  } cf_lane_t;

  typedef struct packed {
    chan_t                          channel;
    period_t                        period;
    cf_lane_t [NUM_ANTENNAS-1:0] lane;
  } cf_sample_t;

  // Matched filter output, to the burst detector and the timing unit
  typedef struct packed {
    exponent_t                   exponent;
    logic signed [MF_MANT_W-1:0] i;
    logic signed [MF_MANT_W-1:0] q;
  } mf_lane_t;

  typedef struct packed {
    chan_t                       channel;
    period_t                     period;
    mf_lane_t [NUM_ANTENNAS-1:0] lane;
  } mf_sample_t;

  // Burst detector to timing unit
  typedef struct packed {
    chan_t    channel;
    period_t  period;
    weights_t weights;
  } burst_start_t;

  // Timing unit to detector, one interpolated symbol
  typedef struct packed {
    exponent_t               exponent;
    logic signed [SYM_W-1:0] i;
    logic signed [SYM_W-1:0] q;
  } sym_lane_t;

  typedef struct packed {
    chan_t                             channel;
    logic                              burst_start;
    period_t                           period;
    sym_lane_t [NUM_ANTENNAS-1:0]      lane;
    timing_t                           timing;
    power_t [NUM_ANTENNAS-1:0]         power;
    weights_t                          weights;
    logic signed [SLIP_W-1:0]          slip;
    period_t                           ready;
    logic                              replay;
    logic                              squelch;
  } symbol_t;

  // Detector to frame sync, one decided symbol
  typedef struct packed {
    chan_t                     channel;
    logic                      burst_start;
    period_t                   period;
    logic [2:0]                bits;
    reliability_t              margin;
    logic                      margin_up;
    angle_t                    diff_phase;
    angle_t                    frequency;
    timing_t                   timing;
    power_t [NUM_ANTENNAS-1:0] power;
    weights_t                  weights;
  } decision_t;

  // Frame sync to payload unit
  typedef enum logic [1:0] {
    FRAME_OPEN  = 2'd0,
    FRAME_BITS  = 2'd1,
    FRAME_ABORT = 2'd2
  } frame_kind_e;

  typedef struct packed {
    logic [TIME_W-1:0]   time_stamp;
    logic [LENGTH_W-1:0] length;
    logic [TYPE_W-1:0]   frame_type;
    logic [SEQ_W-1:0]    frame_sequence;
    timing_t                   timing;
    angle_t                    frequency;
    power_t [NUM_ANTENNAS-1:0] power;
    weights_t                  weights;
    logic                      sync_referenced;
  } frame_header_t;

  typedef struct packed {
    frame_kind_e   kind;
    chan_t         channel;
    logic [1:0]    bit_count;
    logic [2:0]    bits;
    reliability_t [2:0] reliability;
    logic          last;
    frame_header_t header;
  } frame_token_t;

  // Payload unit and RS decoder
  typedef struct packed {
    chan_t                          channel;
    logic                           half;
    logic                           final_codeword;
    logic [GF_W-1:0]                length;
    logic [RS_PARITY-1:0][GF_W-1:0] syndrome;
    logic                           erasure_enable;
    erasure_count_t                 erasure_count;
    logic [ERASURE_MAX-1:0][GF_W-1:0] erasure_position;
  } rs_job_t;

  typedef struct packed {
    chan_t                     channel;
    logic                      half;
    logic                      final_codeword;
    logic                      failed;
    logic                      errata;
    logic                      conflict;
    logic [CORRECTION_COUNT_W-1:0] count;
    logic [CORRECTIONS_MAX-1:0][GF_W-1:0] position;
    logic [CORRECTIONS_MAX-1:0][GF_W-1:0] value;
  } rs_result_t;

  // Payload unit to DMA
  typedef enum logic [1:0] {
    RECORD_OPEN  = 2'd0,
    RECORD_DATA  = 2'd1,
    RECORD_CLOSE = 2'd2
  } record_kind_e;

  typedef enum logic [1:0] {
    STATUS_OK      = 2'd0,
    STATUS_ABORTED = 2'd1,
    STATUS_OVERRUN = 2'd2
  } close_status_e;

  typedef struct packed {
    record_kind_e             kind;
    chan_t                    channel;
    logic [SLOT_OFFSET_W-1:0] offset;
    logic                     burst_first;
    logic                     burst_last;
    logic                     final_codeword;
    logic [AXI_STRB_W-1:0]    strobe;
    logic [AXI_DATA_W-1:0]    data;
    close_status_e            status;
    logic [15:0]              corrected_bytes;
    logic [15:0]              failed_codewords;
    logic                     errata_corrected;
    logic                     conflict;
    frame_header_t            header;
  } record_token_t;

  // Configuration to the front end
  // antenna_enable is the effective enable, channel enable and antenna enable
  typedef struct packed {
    chan_mask_t                           enable;
    chan_mask_t [NUM_ANTENNAS-1:0]        antenna_enable;
    logic [NUM_CHANNELS-1:0][PHASE_W-1:0] phase_increment;
  } frontend_cfg_t;

  // Configuration to the back end
  typedef struct packed {
    chan_mask_t                                enable;
    chan_mask_t [NUM_ANTENNAS-1:0]             antenna_enable;
    power_t                                    ramp_delta;
    power_t                                    squelch_open;
    power_t                                    squelch_close;
    logic [15:0]                               squelch_hang;
    logic [15:0]                               bridge_time;
    logic [3:0]                                noise_shift;
    logic [SYNC_MAG_W-1:0]                     sync_threshold;
    logic [SEARCH_LEN_W-1:0]                   search_length;
    logic                                      erasure_enable;
    reliability_t                              erasure_threshold;
    erasure_count_t                            erasure_max;
    logic                                      dma_enable;
    logic [NUM_CHANNELS-1:0][AXI_ADDR_W-1:0]   ring_base;
    logic [NUM_CHANNELS-1:0][RING_LOG2_W-1:0]  ring_log2_slots;
    logic [NUM_CHANNELS-1:0][RING_INDEX_W-1:0] free_index;
    logic [7:0]                                irq_count;
    logic [23:0]                               irq_timeout;
    logic                                      header_error_clear;
    chan_mask_t                                ring_reset;
    chan_mask_t                                cancel_enable;
    logic [NUM_CHANNELS-1:0][CHAN_W-1:0]       cancel_source;
    cancel_step_t                              cancel_fast;
    cancel_step_t                              cancel_slow;
    logic [NUM_CHANNELS-1:0][PHASE_W-1:0]      phase_increment;
    chan_mask_t                                retune;
  } backend_cfg_t;

  // Per-channel event, one cycle
  typedef struct packed {
    logic  valid;
    chan_t channel;
  } chan_event_t;

  // Events and status from the back end
  typedef struct packed {
    chan_event_t crc_failure;
    chan_event_t candidate_overflow;
    chan_event_t ring_full_drop;
    chan_event_t overrun;
    chan_event_t aborted_frame;
    chan_event_t failed_codeword;
    chan_event_t errata_codeword;
    chan_event_t conflict;
    chan_event_t bus_error;
    chan_event_t record_done;
    chan_event_t burst_start;
    chan_event_t sync_lock;
    chan_event_t cancel_saturation;
  } backend_events_t;

  typedef struct packed {
    logic [NUM_CHANNELS-1:0][RING_INDEX_W-1:0] alloc_index;
    logic [NUM_CHANNELS-1:0][RING_INDEX_W-1:0] done_index;
    logic                                      dma_idle;
    logic                                      header_error;
    chan_t                                     header_error_channel;
    ring_index_t                               header_error_index;
    logic [RECORD_SEQ_W-1:0]                   header_error_sequence;
    logic                                      irq_records;
  } backend_status_t;

  // Log power, 256 per octave, exact at powers of two
  localparam int SQUARE_SUM_W = 32;
  localparam int LEAD_W = 5;

  function automatic logic [LEAD_W-1:0] leading_one(input logic [SQUARE_SUM_W-1:0] value);
    logic [LEAD_W-1:0] lead;
    lead = '0;
    for (int bit_index = 0; bit_index < SQUARE_SUM_W; bit_index++) begin
      if (value[bit_index]) lead = LEAD_W'(bit_index);
    end
    return lead;
  endfunction

  function automatic power_t log_power(input logic [SQUARE_SUM_W-1:0] value,
                                       input logic [LEAD_W-1:0] lead, input exponent_t exponent);
    logic [7:0] fraction;
    if (value == '0) return '0;
    fraction = 8'({value, 8'd0} >> lead);
    return power_t'({lead, 8'd0}) + power_t'({exponent, 9'd0}) + power_t'(fraction);
  endfunction

endpackage
