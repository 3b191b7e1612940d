// Payload unit with the RS decoder, token fields flattened for the C++ testbench
module tb_payload_top
  import lrx_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_frame_valid,
    input  logic     [                     1:0] i_frame_kind,
    input  logic     [              CHAN_W-1:0] i_frame_channel,
    input  logic     [                     1:0] i_frame_bit_count,
    input  logic     [                     2:0] i_frame_bits,
    input  logic     [             3*REL_W-1:0] i_frame_reliability,
    input  logic                                i_frame_last,
    input  logic     [              TIME_W-1:0] i_header_time,
    input  logic     [            LENGTH_W-1:0] i_header_length,
    input  logic     [              TYPE_W-1:0] i_header_type,
    input  logic     [               SEQ_W-1:0] i_header_sequence,
    input  logic     [            TIMING_W-1:0] i_header_timing,
    input  logic     [             ANGLE_W-1:0] i_header_frequency,
    input  logic     [             POWER_W-1:0] i_header_power,
    input  logic     [             POWER_W-1:0] i_header_power_b,
    input  weights_t                            i_header_weights,
    input  logic                                i_header_reference,
    input  logic                                i_erasure_enable,
    input  logic     [               REL_W-1:0] i_erasure_threshold,
    input  logic     [     ERASURE_COUNT_W-1:0] i_erasure_max,
    input  logic                                i_inject,
    input  logic                                i_inject_job_ready,
    input  logic                                i_inject_result_valid,
    input  logic     [              CHAN_W-1:0] i_inject_channel,
    input  logic                                i_inject_half,
    input  logic                                i_inject_final,
    input  logic                                i_inject_failed,
    input  logic                                i_inject_errata,
    input  logic                                i_inject_conflict,
    input  logic     [  CORRECTION_COUNT_W-1:0] i_inject_count,
    input  logic     [CORRECTIONS_MAX*GF_W-1:0] i_inject_position,
    input  logic     [CORRECTIONS_MAX*GF_W-1:0] i_inject_value,
    output logic                                o_frame_ready,
    output logic                                o_record_valid,
    output logic     [                     1:0] o_record_kind,
    output logic     [              CHAN_W-1:0] o_record_channel,
    output logic     [       SLOT_OFFSET_W-1:0] o_record_offset,
    output logic                                o_record_first,
    output logic                                o_record_last,
    output logic                                o_record_final,
    output logic     [          AXI_STRB_W-1:0] o_record_strobe,
    output logic     [          AXI_DATA_W-1:0] o_record_data,
    output logic     [                     1:0] o_record_status,
    output logic     [                    15:0] o_record_corrected,
    output logic     [                    15:0] o_record_failed,
    output logic                                o_record_errata,
    output logic                                o_record_conflict,
    output logic     [              TIME_W-1:0] o_record_time,
    output logic     [            LENGTH_W-1:0] o_record_length,
    output logic     [              TYPE_W-1:0] o_record_type,
    output logic     [               SEQ_W-1:0] o_record_sequence,
    output logic     [            TIMING_W-1:0] o_record_timing,
    output logic     [             ANGLE_W-1:0] o_record_frequency,
    output logic     [             POWER_W-1:0] o_record_power,
    output logic     [             POWER_W-1:0] o_record_power_b,
    output weights_t                            o_record_weights,
    output logic                                o_record_reference,
    input  logic                                i_record_ready,
    output logic                                o_overrun,
    output logic     [              CHAN_W-1:0] o_overrun_channel,
    output logic                                o_failed,
    output logic     [              CHAN_W-1:0] o_failed_channel,
    output logic                                o_errata,
    output logic     [              CHAN_W-1:0] o_errata_channel,
    output logic                                o_conflict,
    output logic     [              CHAN_W-1:0] o_conflict_channel,
    output logic                                o_job_fire,
    output logic                                o_job_valid,
    output logic     [              CHAN_W-1:0] o_job_channel,
    output logic                                o_job_half,
    output logic                                o_job_final,
    output logic     [                GF_W-1:0] o_job_length,
    output logic                                o_job_erasure_enable,
    output logic     [     ERASURE_COUNT_W-1:0] o_job_erasure_count,
    output logic     [    ERASURE_MAX*GF_W-1:0] o_job_erasure_position,
    output logic                                o_result_ready
);

  frame_token_t  frame;
  record_token_t record;
  rs_job_t       job;
  rs_result_t    result;
  rs_result_t    decoder_result;
  logic          job_valid;
  logic          job_ready;
  logic          decoder_job_ready;
  logic          result_valid;
  logic          decoder_result_valid;
  logic          result_ready;
  chan_event_t   overrun;
  chan_event_t   failed;
  chan_event_t   errata;
  chan_event_t   conflict;

  always_comb begin
    frame = '0;
    frame.kind = frame_kind_e'(i_frame_kind);
    frame.channel = i_frame_channel;
    frame.bit_count = i_frame_bit_count;
    frame.bits = i_frame_bits;
    frame.reliability = i_frame_reliability;
    frame.last = i_frame_last;
    frame.header.time_stamp = i_header_time;
    frame.header.length = i_header_length;
    frame.header.frame_type = i_header_type;
    frame.header.frame_sequence = i_header_sequence;
    frame.header.timing = i_header_timing;
    frame.header.frequency = i_header_frequency;
    frame.header.power[ANTENNA_A] = i_header_power;
    frame.header.power[ANTENNA_B] = i_header_power_b;
    frame.header.weights = i_header_weights;
    frame.header.sync_referenced = i_header_reference;
  end

  lrx_payload u_payload (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_valid      (i_frame_valid),
      .i_frame            (frame),
      .o_frame_ready      (o_frame_ready),
      .o_job_valid        (job_valid),
      .o_job              (job),
      .i_job_ready        (job_ready),
      .i_result_valid     (result_valid),
      .i_result           (result),
      .o_result_ready     (result_ready),
      .o_record_valid     (o_record_valid),
      .o_record           (record),
      .i_record_ready     (i_record_ready),
      .o_overrun          (overrun),
      .o_failed_codeword  (failed),
      .o_errata_codeword  (errata),
      .o_conflict         (conflict),
      .i_erasure_enable   (i_erasure_enable),
      .i_erasure_threshold(i_erasure_threshold),
      .i_erasure_max      (i_erasure_max)
  );

  // The testbench can stand in for the decoder to return any result
  lrx_rs_decoder u_decoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (job_valid && !i_inject),
      .i_job         (job),
      .o_job_ready   (decoder_job_ready),
      .o_result_valid(decoder_result_valid),
      .o_result      (decoder_result),
      .i_result_ready(result_ready && !i_inject)
  );

  assign job_ready = i_inject ? i_inject_job_ready : decoder_job_ready;
  assign result_valid = i_inject ? i_inject_result_valid : decoder_result_valid;

  always_comb begin
    if (i_inject) begin
      result = '0;
      result.channel = i_inject_channel;
      result.half = i_inject_half;
      result.final_codeword = i_inject_final;
      result.failed = i_inject_failed;
      result.errata = i_inject_errata;
      result.conflict = i_inject_conflict;
      result.count = i_inject_count;
      result.position = i_inject_position;
      result.value = i_inject_value;
    end else begin
      result = decoder_result;
    end
  end

  assign o_record_kind = record.kind;
  assign o_record_channel = record.channel;
  assign o_record_offset = record.offset;
  assign o_record_first = record.burst_first;
  assign o_record_last = record.burst_last;
  assign o_record_final = record.final_codeword;
  assign o_record_strobe = record.strobe;
  assign o_record_data = record.data;
  assign o_record_status = record.status;
  assign o_record_corrected = record.corrected_bytes;
  assign o_record_failed = record.failed_codewords;
  assign o_record_errata = record.errata_corrected;
  assign o_record_conflict = record.conflict;
  assign o_record_time = record.header.time_stamp;
  assign o_record_length = record.header.length;
  assign o_record_type = record.header.frame_type;
  assign o_record_sequence = record.header.frame_sequence;
  assign o_record_timing = record.header.timing;
  assign o_record_frequency = record.header.frequency;
  assign o_record_power = record.header.power[ANTENNA_A];
  assign o_record_power_b = record.header.power[ANTENNA_B];
  assign o_record_weights = record.header.weights;
  assign o_record_reference = record.header.sync_referenced;
  assign o_overrun = overrun.valid;
  assign o_overrun_channel = overrun.channel;
  assign o_failed = failed.valid;
  assign o_failed_channel = failed.channel;
  assign o_errata = errata.valid;
  assign o_errata_channel = errata.channel;
  assign o_conflict = conflict.valid;
  assign o_conflict_channel = conflict.channel;
  assign o_job_fire = job_valid && job_ready;
  assign o_job_valid = job_valid;
  assign o_job_channel = job.channel;
  assign o_job_half = job.half;
  assign o_job_final = job.final_codeword;
  assign o_job_length = job.length;
  assign o_job_erasure_enable = job.erasure_enable;
  assign o_job_erasure_count = job.erasure_count;
  assign o_job_erasure_position = job.erasure_position;
  assign o_result_ready = result_ready;

endmodule
