// Random driver for the payload record properties in simulation
module tb_lrx_payload_formal;

  import lrx_pkg::*;

  localparam int CHANNEL_BITS = 2;
  localparam int LENGTH_BITS = 10;
  localparam int CHANNELS = 1 << CHANNEL_BITS;
  localparam int CYCLES = 400000;
  localparam int MIN_OK = 100;
  localparam int MIN_ABORTED = 20;
  localparam int MIN_OVERRUN = 8;
  localparam int MIN_DROPPED = 4;
  localparam int MIN_MULTI = 20;
  localparam int DRAIN_CYCLES = 5000;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            valid;
  frame_token_t                    frame;
  logic                            job_take;
  logic                            result_give;
  logic                            failed;
  logic                            errata;
  logic                            conflict;
  logic      [CORRECTION_COUNT_W-1:0]        count;
  logic      [CORRECTIONS_MAX-1:0][GF_W-1:0] position;
  logic      [CORRECTIONS_MAX-1:0][GF_W-1:0] value;
  logic                            erasure_enable;
  reliability_t                    erasure_threshold;
  erasure_count_t                  erasure_max;
  logic                            record_ready;

  int                              bits_left   [CHANNELS];
  int                              closes_ok;
  int                              closes_aborted;
  int                              closes_overrun;
  int                              dropped;
  int                              multi_codeword;

  lrx_payload_formal #(
      .CHANNEL_BITS(CHANNEL_BITS),
      .LENGTH_BITS (LENGTH_BITS),
      .HOLD_RESET  (1'b0)
  ) u_props (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (valid),
      .i_frame       (frame),
      .i_job_take    (job_take),
      .i_result_give (result_give),
      .i_failed      (failed),
      .i_errata      (errata),
      .i_conflict    (conflict),
      .i_count       (count),
      .i_position    (position),
      .i_value       (value),
      .i_erasure_enable   (erasure_enable),
      .i_erasure_threshold(erasure_threshold),
      .i_erasure_max      (erasure_max),
      .i_record_ready(record_ready)
  );

  always #1 clk = ~clk;

  // Bits still owed to each frame, and the records seen
  always @(posedge clk) begin
    if (u_props.frame_fire) begin
      case (u_props.frame.kind)
        FRAME_OPEN: begin
          int length;
          int codewords;
          length = int'(u_props.frame.header.length);
          codewords = (length + RS_K - 1) / RS_K;
          bits_left[u_props.frame.channel] <= 8 * (length + RS_PARITY * codewords);
        end
        FRAME_BITS: begin
          bits_left[u_props.frame.channel] <= bits_left[u_props.frame.channel]
              - int'(u_props.frame.bit_count);
        end
        default: begin
        end
      endcase
    end
    if (rst_n && u_props.record_fire && u_props.record.kind == RECORD_CLOSE) begin
      case (u_props.record.status)
        STATUS_OK: begin
          closes_ok <= closes_ok + 1;
          if (u_props.codeword > 1) multi_codeword <= multi_codeword + 1;
        end
        STATUS_ABORTED: closes_aborted <= closes_aborted + 1;
        default: closes_overrun <= closes_overrun + 1;
      endcase
    end
    if (rst_n && u_props.u_payload.drain_drop) dropped <= dropped + 1;
  end

  initial begin
    int channel;
    int left;
    closes_ok = 0;
    closes_aborted = 0;
    closes_overrun = 0;
    dropped = 0;
    multi_codeword = 0;
    valid = 1'b0;
    frame = '0;
    job_take = 1'b0;
    result_give = 1'b0;
    failed = 1'b0;
    errata = 1'b0;
    conflict = 1'b0;
    erasure_enable = 1'b0;
    erasure_threshold = '0;
    erasure_max = '0;
    count = '0;
    position = '0;
    value = '0;
    record_ready = 1'b0;
    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int index = 0; index < $bits(frame_token_t); index += 32) begin
        frame[index+:32] = $urandom;
      end
      channel = int'($urandom % CHANNELS);
      frame.channel = chan_t'(channel);
      // Mostly short frames, so that many records complete
      if ($urandom % 2 == 0) frame.header.length = LENGTH_W'($urandom % 24);
      left = bits_left[channel];
      if (!u_props.in_frame_r[channel]) begin
        frame.kind = ($urandom % 400 == 0) ? FRAME_ABORT : FRAME_OPEN;
        valid = ($urandom % 6) == 0;
      end else begin
        frame.kind = ($urandom % 3000 == 0) ? FRAME_ABORT : FRAME_BITS;
        frame.bit_count = ($urandom % 8 == 0) ? 2'(1 + $urandom % 3) : 2'd3;
        // The last token ends the frame, now and then early or after extra bits
        frame.last = left <= int'(frame.bit_count);
        if ($urandom % 20000 == 0) frame.last = 1'b1;
        if (left <= 0 && $urandom % 4 == 0) frame.last = 1'b0;
        valid = ($urandom % 8) != 0;
      end
      job_take = (cycle % 30000 >= 8000) && ($urandom % 8) < 6;
      result_give = ($urandom % 8) < 5;
      failed = ($urandom % 8) == 0;
      errata = ($urandom % 4) == 0;
      conflict = ($urandom % 16) == 0;
      count = CORRECTION_COUNT_W'($urandom);
      position = {$urandom, $urandom};
      value = {$urandom, $urandom};
      // Erasure settings change now and then, MAX at any value the harness clamps
      if ($urandom % 500 == 0) begin
        erasure_enable = 1'($urandom);
        erasure_threshold = reliability_t'($urandom);
        erasure_max = erasure_count_t'($urandom);
      end
      // Long decoder and DMA stalls now and then, so that frames overrun
      record_ready = (cycle % 20000 >= 8000) && ($urandom % 16) < 14;
      rst_n = (cycle % 199999) != 150000;
    end
    // Wind down: every frame is aborted, then the unit drains with the DMA
    // and the decoder always ready, and every record must have closed
    job_take = 1'b1;
    result_give = 1'b1;
    record_ready = 1'b1;
    rst_n = 1'b1;
    for (int index = 0; index < CHANNELS; index++) begin
      frame = '0;
      frame.kind = FRAME_ABORT;
      frame.channel = chan_t'(index);
      valid = 1'b1;
      repeat (10) @(negedge clk);
    end
    valid = 1'b0;
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (u_props.open_r != '0 || u_props.record_valid || u_props.decoder_count_r != '0
        || u_props.pending_r != '0 || u_props.u_payload.record_open_r != '0) begin
      $display("FAIL: after the wind-down, open records %b, jobs in the decoder %0d",
               u_props.open_r, u_props.decoder_count_r);
      $fatal(1);
    end
    if (closes_ok < MIN_OK || closes_aborted < MIN_ABORTED || closes_overrun < MIN_OVERRUN
        || dropped < MIN_DROPPED || multi_codeword < MIN_MULTI) begin
      $display("FAIL: closes ok %0d (%0d with two or more codewords), aborted %0d, overrun %0d, dropped results %0d",
               closes_ok, multi_codeword, closes_aborted, closes_overrun, dropped);
      $fatal(1);
    end
    $display("closes ok %0d (%0d with two or more codewords), aborted %0d, overrun %0d, dropped results %0d",
             closes_ok, multi_codeword, closes_aborted, closes_overrun, dropped);
    $display("PASS");
    $finish;
  end

endmodule
