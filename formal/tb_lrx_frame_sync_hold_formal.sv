// Random driver for the frame sync's input hold bounds in simulation. Every
// channel sends bursts with a clean sync word, a header that passes its CRC
// and a short payload, so most channels have a frame open when a group of
// them is disabled and their aborts pile up behind the output queue. The
// output is stalled at random in one phase and taken at least every third
// cycle in the other.
module tb_lrx_frame_sync_hold_formal;

  import lrx_pkg::*;
  import lrx_tables_pkg::SYNC_WORD;
  import lrx_tables_pkg::GRAY_TO_SECTOR;
  import lrx_tables_pkg::SECTOR_TO_GRAY;

  localparam int CYCLES = 2000000;
  localparam int PHASE_CYCLES = 5000;
  localparam int OUTPUT_DEPTH = 4;
  localparam int HOLD_STEPS = OUTPUT_DEPTH - 2 + NUM_CHANNELS;
  localparam int PAYLOAD_PACE = 3;
  localparam int HOLD_BOUND = PAYLOAD_PACE * HOLD_STEPS;
  localparam int LONG_HOLD = 40;
  localparam int NEAR_BOUND = HOLD_BOUND - 3;
  localparam int MANY_OPEN = 16;
  localparam int MIN_LOCKS = 1000;
  localparam int MIN_COVER_HITS = 10;
  localparam int MAX_BURST = 1024;
  localparam int HEADER_SYMBOLS = (HEADER_BITS + 2) / 3;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  chan_mask_t                enable;
  logic                      valid;
  decision_t                 decision;
  logic                      ready;
  logic                      mf_valid;
  period_t                   mf_period;
  logic         [TIME_W-1:0] station_time;
  logic                      output_ready;

  logic                      output_valid;
  frame_token_t              token;
  chan_mask_t                frame_open;
  chan_mask_t                frame_active;
  chan_t                     reference_channel;
  period_t                   reference_period;
  chan_event_t               release_event;
  chan_event_t               lock_event;
  chan_event_t               crc_event;
  chan_event_t               overflow_event;
  chan_event_t               abort_event;

  lrx_frame_sync u_fs (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_enable            (enable),
      .i_sync_threshold    (SYNC_MAG_W'(192)),
      .i_search_length     (SEARCH_LEN_W'(64)),
      .i_valid             (valid),
      .i_decision          (decision),
      .o_ready             (ready),
      .i_mf_valid          (mf_valid),
      .i_mf_period         (mf_period),
      .i_station_time      (station_time),
      .i_victim            ('0),
      .o_reference_channel (reference_channel),
      .o_reference_period  (reference_period),
      .i_reference         (1'b0),
      .o_valid             (output_valid),
      .o_token             (token),
      .i_ready             (output_ready),
      .o_frame_open        (frame_open),
      .o_frame_active      (frame_active),
      .o_release           (release_event),
      .o_sync_lock         (lock_event),
      .o_crc_failure       (crc_event),
      .o_candidate_overflow(overflow_event),
      .o_aborted_frame     (abort_event)
  );

  always #1 clk = ~clk;

  // Hold counters, kept here from the ports alone
  logic output_waits;
  int   hold_r;
  int   steps_r;
  int   wait_run_r;
  logic paced_r;
  logic paced;
  int   hold_now;
  int   steps_now;

  assign output_waits = output_valid && !output_ready;
  assign paced = (ready || paced_r) && !(output_waits && wait_run_r >= PAYLOAD_PACE - 1);
  assign hold_now = hold_r + 1;
  assign steps_now = steps_r + int'(!output_waits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_r     <= 0;
      steps_r    <= 0;
      wait_run_r <= 0;
      paced_r    <= 1'b1;
    end else begin
      hold_r     <= ready ? 0 : hold_now;
      steps_r    <= ready ? 0 : steps_now;
      wait_run_r <= output_waits ? wait_run_r + 1 : 0;
      paced_r    <= ready || paced;
    end
  end

  int failures;

  hold_steps_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> steps_now <= HOLD_STEPS)
  else begin
    failures++;
    $error("hold of %0d cycles with %0d in which the output did not wait", $sampled(hold_now),
           $sampled(steps_now));
  end

  hold_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) !ready && paced |-> hold_now <= HOLD_BOUND)
  else begin
    failures++;
    $error("paced hold of %0d cycles", $sampled(hold_now));
  end

  long_hold_c :
  cover property (@(posedge clk) disable iff (!rst_n) !ready && hold_now == LONG_HOLD);

  long_paced_hold_c :
  cover property (@(posedge clk) disable iff (!rst_n) !ready && paced && hold_now == LONG_HOLD);

  near_bound_c :
  cover property (@(posedge clk) disable iff (!rst_n) !ready && paced && hold_now == NEAR_BOUND);

  all_steps_c :
  cover property (@(posedge clk) disable iff (!rst_n)
                  !ready && steps_now == HOLD_STEPS && !output_waits);

  // Cover hits and the longest holds, for the summary
  int long_holds;
  int long_paced_holds;
  int near_bound_holds;
  int all_step_holds;
  int longest_hold;
  int longest_paced_hold;
  int most_steps;
  int locks;
  int aborts;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!ready && hold_now == LONG_HOLD) long_holds <= long_holds + 1;
      if (!ready && paced && hold_now == LONG_HOLD) long_paced_holds <= long_paced_holds + 1;
      if (!ready && paced && hold_now == NEAR_BOUND) near_bound_holds <= near_bound_holds + 1;
      if (!ready && steps_now == HOLD_STEPS && !output_waits) begin
        all_step_holds <= all_step_holds + 1;
      end
      if (!ready && hold_now > longest_hold) longest_hold <= hold_now;
      if (!ready && paced && hold_now > longest_paced_hold) longest_paced_hold <= hold_now;
      if (!ready && steps_now > most_steps) most_steps <= steps_now;
      if (lock_event.valid) locks <= locks + 1;
      if (abort_event.valid) aborts <= aborts + 1;
    end
  end

  logic taken;

  always @(posedge clk) taken <= valid && ready;

  // Bursts: sector of every symbol after the burst start
  typedef logic [2:0] sector_t;

  sector_t  burst_sectors  [NUM_CHANNELS] [MAX_BURST];
  int       burst_length   [NUM_CHANNELS];
  int       burst_place    [NUM_CHANNELS];
  weights_t burst_weights  [NUM_CHANNELS];
  int       frames_started;

  function automatic logic [CRC_W-1:0] header_crc(input logic [23:0] word);
    logic [CRC_W-1:0] crc;
    crc = '1;
    for (int place = 23; place >= 0; place--) begin
      crc = crc[CRC_W-1] ^ word[place] ? (crc << 1) ^ CRC_W'(16'h1021) : crc << 1;
    end
    return crc;
  endfunction

  // Filler, sync word, header with the first two payload bits, payload and
  // a random tail. Lengths stay short so a burst fits its table.
  task automatic new_burst(input int channel);
    int                          filler;
    int                          length;
    int                          codewords;
    int                          payload_bits;
    int                          symbols;
    int                          place;
    logic [                23:0] fields;
    logic [HEADER_SYMBOLS*3-1:0] header_bits;
    logic [                 2:0] gray;

    filler = $urandom % 6;
    length = 1 + $urandom % 300;
    codewords = (length + RS_K - 1) / RS_K;
    payload_bits = 8 * (length + RS_PARITY * codewords) - 2;
    fields = {LENGTH_W'(length), TYPE_W'($urandom), SEQ_W'($urandom)};
    header_bits = {fields, header_crc(fields), 2'($urandom)};
    place = 0;
    for (int index = 0; index < filler; index++) begin
      burst_sectors[channel][place++] = sector_t'($urandom);
    end
    for (int index = 0; index < SYNC_LEN; index++) begin
      burst_sectors[channel][place++] = sector_t'(SYNC_WORD[index]);
    end
    for (int index = 0; index < HEADER_SYMBOLS; index++) begin
      gray = header_bits[HEADER_SYMBOLS*3-1-3*index-:3];
      burst_sectors[channel][place++] = sector_t'(GRAY_TO_SECTOR[gray]);
    end
    symbols = (payload_bits + 2) / 3 + $urandom % 8;
    for (int index = 0; index < symbols; index++) begin
      burst_sectors[channel][place++] = sector_t'($urandom);
    end
    burst_length[channel] = place;
    burst_place[channel]  = -1;
    case ($urandom % 3)
      0: burst_weights[channel].mask = 2'b01;
      1: burst_weights[channel].mask = 2'b10;
      default: burst_weights[channel].mask = 2'b11;
    endcase
    burst_weights[channel].shifted = 1'($urandom);
    burst_weights[channel].shift = burst_weights[channel].mask == 2'b11 ?
        WEIGHT_SHIFT_W'($urandom) : '0;
    frames_started++;
  endtask

  // Next decision of a channel, a burst start first
  task automatic next_decision(input int channel);
    decision_t next;
    sector_t   sector;
    if (burst_place[channel] >= burst_length[channel]) new_burst(channel);
    next = '0;
    next.channel = chan_t'(channel);
    next.period = mf_period;
    next.timing = timing_t'($urandom);
    next.power[0] = power_t'($urandom);
    next.power[1] = power_t'($urandom);
    next.weights = burst_weights[channel];
    next.margin = reliability_t'($urandom);
    next.margin_up = 1'($urandom);
    if (burst_place[channel] < 0) begin
      next.burst_start = 1'b1;
      sector = sector_t'($urandom);
    end else begin
      sector = burst_sectors[channel][burst_place[channel]];
    end
    next.bits = SECTOR_TO_GRAY[sector];
    next.diff_phase = angle_t'({sector, 13'd0});
    burst_place[channel]++;
    decision = next;
  endtask

  int   channel_pick;
  int   disabled_left;
  int   stall_left;
  logic paced_phase;
  logic strict_pace;
  int   run;

  initial begin
    long_holds = 0;
    long_paced_holds = 0;
    near_bound_holds = 0;
    all_step_holds = 0;
    longest_hold = 0;
    longest_paced_hold = 0;
    most_steps = 0;
    locks = 0;
    aborts = 0;
    failures = 0;
    frames_started = 0;
    disabled_left = 0;
    stall_left = 0;
    run = 0;
    paced_phase = 1'b0;
    strict_pace = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) new_burst(channel);
    enable = '1;
    valid = 1'b0;
    decision = '0;
    mf_valid = 1'b0;
    mf_period = '0;
    station_time = '0;
    output_ready = 1'b1;
    // The header's symbol checks read the phase history, which has no reset,
    // so they are held off until every channel has filled its history once
    $assertoff(0, u_fs.u_header);

    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int round = 0; round < SYNC_LEN; round++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        decision = '0;
        decision.channel = chan_t'(channel);
        decision.period = mf_period;
        decision.diff_phase = angle_t'($urandom);
        valid = 1'b1;
        @(negedge clk);
      end
    end
    valid = 1'b0;
    repeat (20) @(negedge clk);
    $asserton(0, u_fs.u_header);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      station_time = station_time + 1'b1;
      mf_valid = cycle % 32 == 0;
      if (mf_valid) mf_period = mf_period + 1'b1;

      // Now and then a group of channels is disabled, more likely while most
      // of them have a frame open. Their streams start over with a burst start.
      if (disabled_left > 0) begin
        disabled_left--;
        if (disabled_left == 0) enable = '1;
      end else if ($urandom % ($countones(frame_open) >= MANY_OPEN ? 40 : 3000) == 0) begin
        enable = $urandom % 4 != 0 ? '0 : chan_mask_t'($urandom);
        disabled_left = 20 + $urandom % 200;
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (!enable[channel]) burst_place[channel] = burst_length[channel];
        end
      end

      // A decision offered stays until it is taken, as from the detector.
      // Disabled channels send nothing, so no burst start is lost.
      if (!valid || taken) begin
        channel_pick = $urandom % NUM_CHANNELS;
        valid = ($urandom % 3) != 0 && enable[channel_pick];
        if (valid) next_decision(channel_pick);
      end

      // Output phases: random stalls with spells, or taken at least every
      // third cycle, in some phases exactly every third one
      if (cycle % PHASE_CYCLES == 0) begin
        paced_phase = ~paced_phase;
        strict_pace = 1'($urandom);
      end
      if (paced_phase) begin
        output_ready = run >= PAYLOAD_PACE - 1 || (!strict_pace && ($urandom % 16) == 0);
      end else begin
        if (stall_left > 0) stall_left--;
        else if ($urandom % 1000 == 0) stall_left = 1 + $urandom % 120;
        output_ready = stall_left == 0 && ($urandom % 3) != 0;
      end
      run = (output_valid && !output_ready) ? run + 1 : 0;

      if (cycle == CYCLES / 2) rst_n = 1'b0;
      if (cycle == CYCLES / 2 + 4) rst_n = 1'b1;
    end
    $display("%0d bursts, %0d locks, %0d aborts", frames_started, locks, aborts);
    $display("longest hold %0d, longest paced hold %0d, most steps %0d", longest_hold,
             longest_paced_hold, most_steps);
    $display("holds reaching %0d cycles %0d, paced %0d, paced reaching %0d cycles %0d", LONG_HOLD,
             long_holds, long_paced_holds, NEAR_BOUND, near_bound_holds);
    $display("holds reaching %0d steps %0d", HOLD_STEPS, all_step_holds);
    if (failures != 0) begin
      $display("FAIL: %0d hold assertion failures", failures);
      $fatal(1);
    end
    if (locks < MIN_LOCKS || long_holds < MIN_COVER_HITS || long_paced_holds < MIN_COVER_HITS ||
        near_bound_holds < MIN_COVER_HITS || all_step_holds < MIN_COVER_HITS) begin
      $display("FAIL: too few locks or long holds");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
