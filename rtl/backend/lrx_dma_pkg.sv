// Types and sizes shared by the DMA submodules
package lrx_dma_pkg;
  import lrx_pkg::*;

  // Write-data buffer
  localparam int BUFFER_DEPTH = 64;
  localparam int ENTRY_W = $clog2(BUFFER_DEPTH);
  localparam int BUFFER_COUNT_W = ENTRY_W + 1;
  typedef logic [ENTRY_W-1:0] entry_t;

  // Beats and slots
  localparam int BEAT_BYTES_LOG2 = $clog2(AXI_STRB_W);
  localparam int BEAT_INDEX_W = SLOT_OFFSET_W - BEAT_BYTES_LOG2;
  localparam int SLOT_BEATS = SLOT_BYTES / AXI_STRB_W;
  localparam int BEATS_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int SLOT_ADDR_W = AXI_ADDR_W - SLOT_OFFSET_W;
  localparam int HEADER_BEATS = 2;
  typedef logic [SLOT_ADDR_W-1:0] slot_addr_t;
  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;
  typedef logic [BEATS_W-1:0] beat_count_t;

  // Record banks
  localparam int NUM_BANKS = 2;
  localparam int PENDING_W = 4;
  localparam int PAYLOAD_BYTES_W = 12;
  localparam int HEADER_RAM_DEPTH = NUM_CHANNELS * NUM_BANKS;
  localparam int FRAME_HEADER_W = $bits(frame_header_t);
  typedef logic [PENDING_W-1:0] pending_t;

  // Queues and outstanding bursts
  localparam int MID_QUEUE_DEPTH = 8;
  localparam int FINAL_QUEUE_DEPTH = NUM_CHANNELS * NUM_BANKS;
  localparam int WRITE_QUEUE_DEPTH = AXI_MAX_OUTSTANDING;
  localparam int OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int MID_QUEUED_W = $clog2(MID_QUEUE_DEPTH + 1);

  // Interrupt coalescing
  localparam int IRQ_COUNT_W = 8;
  localparam int IRQ_TIMEOUT_W = 24;

  typedef enum logic [1:0] {
    BANK_FREE   = 2'd0,
    BANK_OPEN   = 2'd1,
    BANK_CLOSED = 2'd2,
    BANK_HEADER = 2'd3
  } bank_state_e;

  typedef enum logic [1:0] {
    MODE_IDLE    = 2'd0,
    MODE_OPEN    = 2'd1,
    MODE_DISCARD = 2'd2
  } chan_mode_e;

  // One buffered burst waiting for its address
  typedef struct packed {
    chan_t       channel;
    logic        bank;
    entry_t      first_entry;
    beat_count_t beats;
    beat_index_t beat_offset;
  } burst_t;

  // One issued burst, from its address handshake to its response
  typedef struct packed {
    logic                    header;
    chan_t                   channel;
    logic                    bank;
    entry_t                  first_entry;
    beat_count_t             beats;
    ring_index_t             index;
    logic [RECORD_SEQ_W-1:0] record_sequence;
  } write_job_t;

  // Record fields known at close
  typedef struct packed {
    close_status_e              status;
    logic                       data_error;
    logic [15:0]                corrected_bytes;
    logic [15:0]                failed_codewords;
    logic                       errata_corrected;
    logic                       conflict;
    logic [PAYLOAD_BYTES_W-1:0] payload_bytes;
  } close_info_t;

endpackage
