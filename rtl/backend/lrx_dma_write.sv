// DMA write-data channel. Issued bursts are read out in address order, one
// beat per cycle: data beats follow the entry chain of the write-data buffer
// and hand each entry back to the free list, header beats are built from the
// header RAM and the bank's close fields. A two-entry output queue absorbs
// the one-cycle RAM read latency, so W runs at full rate.

module lrx_dma_write
  import lrx_pkg::*;
  import lrx_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Bursts accepted by the address channel
    input logic       i_job_valid,
    input write_job_t i_job,

    // Write-data buffer and its entry chain, a read frees the entry
    output logic                    o_buffer_read,
    output entry_t                  o_buffer_entry,
    input  logic   [AXI_DATA_W-1:0] i_buffer_data,
    input  logic   [AXI_STRB_W-1:0] i_buffer_strobe,
    input  entry_t                  i_link_next,

    // Header RAM and record bank
    output logic          o_header_read,
    output chan_t         o_header_channel,
    output logic          o_header_bank,
    input  close_info_t   i_header_info,
    input  frame_header_t i_header_fields,

    // AXI4 write data
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,

    output logic o_idle
);

  localparam int BEAT_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int OUTPUT_DEPTH = 2;
  localparam int OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int STATUS_BYTE_W = 8;

  typedef enum logic [1:0] {
    BEAT_DATA    = 2'd0,
    BEAT_HEADER0 = 2'd1,
    BEAT_HEADER1 = 2'd2
  } beat_kind_e;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strobe;
    logic                  last;
  } w_beat_t;

  // Issued bursts
  write_job_t                                   job;
  logic                                         job_empty;
  logic                                         job_pop;
  logic                                         job_full;
  logic       [$clog2(WRITE_QUEUE_DEPTH+1)-1:0] job_count;

  lrx_fifo #(
      .WIDTH($bits(write_job_t)),
      .DEPTH(WRITE_QUEUE_DEPTH)
  ) u_job_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_job_valid),
      .i_data (i_job),
      .o_full (job_full),
      .i_pop  (job_pop),
      .o_data (job),
      .o_empty(job_empty),
      .o_count(job_count)
  );

  // Output queue in front of W
  w_beat_t                      out_push_beat;
  w_beat_t                      out_head;
  logic                         out_push;
  logic                         out_pop;
  logic                         out_empty;
  logic                         out_full;
  logic    [OUTPUT_COUNT_W-1:0] out_count;

  lrx_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OUTPUT_DEPTH)
  ) u_output_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (out_push_beat),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_wvalid = !out_empty;
  assign o_wdata  = out_head.data;
  assign o_wstrb  = out_head.strobe;
  assign o_wlast  = out_head.last;
  assign out_pop  = o_wvalid && i_wready;

  // Read stage
  logic                           inflight_valid_r;
  beat_kind_e                     inflight_kind_r;
  logic                           inflight_last_r;
  chan_t                          inflight_channel_r;
  close_info_t                    inflight_info_r;
  logic        [RECORD_SEQ_W-1:0] inflight_sequence_r;
  beat_count_t                    beat_r;
  entry_t                         entry_r;
  logic        [  AXI_DATA_W-1:0] header_high_r;

  logic                           room;
  logic                           read_fire;
  logic                           last_beat;
  entry_t                         read_entry;

  // A beat may be read when the output queue still has room for it after the
  // beats already in flight, counting the pop of this cycle
  assign room = (OUTPUT_COUNT_W + 1)'(out_count) + (OUTPUT_COUNT_W + 1)'(inflight_valid_r)
      < (OUTPUT_COUNT_W + 1)'(OUTPUT_DEPTH) + (OUTPUT_COUNT_W + 1)'(out_pop);
  assign read_fire = !job_empty && room;
  assign last_beat = beat_r == job.beats - 1'b1;
  assign read_entry = (beat_r == '0) ? job.first_entry : entry_r;
  assign job_pop = read_fire && last_beat;

  assign o_buffer_read = read_fire && !job.header;
  assign o_buffer_entry = read_entry;

  assign o_header_read = read_fire && job.header && beat_r == '0;
  assign o_header_channel = job.channel;
  assign o_header_bank = job.bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_valid_r <= 1'b0;
      beat_r           <= '0;
    end else begin
      inflight_valid_r <= read_fire;
      if (read_fire) begin
        beat_r <= last_beat ? '0 : beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_fire) begin
      entry_r         <= i_link_next;
      inflight_last_r <= last_beat;
      if (!job.header) begin
        inflight_kind_r <= BEAT_DATA;
      end else if (beat_r == '0) begin
        inflight_kind_r     <= BEAT_HEADER0;
        inflight_channel_r  <= job.channel;
        inflight_info_r     <= i_header_info;
        inflight_sequence_r <= job.record_sequence;
      end else begin
        inflight_kind_r <= BEAT_HEADER1;
      end
    end
  end

  // Header beats
  logic [STATUS_BYTE_W-1:0] status_byte;
  logic [AXI_DATA_W-1:0]    header_low;
  logic [AXI_DATA_W-1:0]    header_high;

  always_comb begin
    status_byte = '0;
    status_byte[1:0] = inflight_info_r.status;
    status_byte[2] = inflight_info_r.data_error;
    status_byte[3] = inflight_info_r.failed_codewords != '0;
    status_byte[4] = inflight_info_r.errata_corrected;
    status_byte[5] = inflight_info_r.conflict;
    status_byte[6] = i_header_fields.sync_referenced;

    header_low = '0;
    header_low[63:0] = i_header_fields.time_stamp;
    header_low[64+:LENGTH_W] = i_header_fields.length;
    header_low[80+:TYPE_W] = i_header_fields.frame_type;
    header_low[84+:WEIGHT_SHIFT_W] = i_header_fields.weights.shift;
    header_low[87] = i_header_fields.weights.shifted;
    header_low[88+:SEQ_W] = i_header_fields.frame_sequence;
    header_low[96+:CHAN_W] = inflight_channel_r;
    header_low[100+:NUM_ANTENNAS] = i_header_fields.weights.mask;
    header_low[104+:STATUS_BYTE_W] = status_byte;
    header_low[112+:POWER_W] = i_header_fields.power[ANTENNA_A];

    header_high = '0;
    header_high[0+:TIMING_W] = i_header_fields.timing;
    header_high[16+:ANGLE_W] = i_header_fields.frequency;
    header_high[32+:16] = inflight_info_r.corrected_bytes;
    header_high[48+:16] = inflight_info_r.failed_codewords;
    header_high[64+:PAYLOAD_BYTES_W] = inflight_info_r.payload_bytes;
    header_high[80+:POWER_W] = i_header_fields.power[ANTENNA_B];
    header_high[96+:RECORD_SEQ_W] = inflight_sequence_r;
  end

  always_ff @(posedge i_clk) begin
    if (inflight_valid_r && inflight_kind_r == BEAT_HEADER0) begin
      header_high_r <= header_high;
    end
  end

  // Beat into the output queue
  assign out_push = inflight_valid_r;

  always_comb begin
    out_push_beat.last = inflight_last_r;
    unique case (inflight_kind_r)
      BEAT_HEADER0: begin
        out_push_beat.data   = header_low;
        out_push_beat.strobe = '1;
      end
      BEAT_HEADER1: begin
        out_push_beat.data   = header_high_r;
        out_push_beat.strobe = '1;
      end
      default: begin
        out_push_beat.data   = i_buffer_data;
        out_push_beat.strobe = i_buffer_strobe;
      end
    endcase
  end

  assign o_idle = job_empty && !inflight_valid_r && out_empty;

  // Fill counts only feed assertions
  logic unused_job;
  assign unused_job = ^{job_full, job_count, job.index, out_full};

`ifndef SYNTHESIS
  w_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=>
                   o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ))
  else $error("lrx_dma_write: W payload changed while stalled");

  job_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !job_full)
  else $error("lrx_dma_write: more issued bursts than outstanding slots");

  output_room_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full || out_pop)
  else $error("lrx_dma_write: output queue overflow");

  job_beats_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !job_empty |-> job.beats != '0 && beat_r < job.beats)
  else $error("lrx_dma_write: beat %0d of a %0d-beat burst", beat_r, job.beats);
`endif

endmodule
