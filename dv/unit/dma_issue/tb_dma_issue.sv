// DMA address issue against the AXI handshake rules and the header round robin
module tb_dma_issue;
  import lrx_pkg::*;

  localparam int RESPONSE_DELAY = 20;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RING_LOG2 = 2;
  localparam int SLOT_BYTES = 2048;
  localparam int HEADER_BYTES = 32;
  localparam int BEAT_BYTES = 16;
  localparam logic [1:0] RESP_OKAY = 2'd0;

  typedef enum {
    SLAVE_WAITS_FOR_VALID,
    SLAVE_SCHEDULED
  } aw_mode_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  backend_cfg_t cfg;
  logic token_valid;
  record_token_t token;
  logic token_ready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready = 1'b0;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid = 1'b0;
  logic bready;
  ring_index_t [NUM_CHANNELS-1:0] alloc_index;
  ring_index_t [NUM_CHANNELS-1:0] done_index;
  logic dma_idle;
  logic header_error;
  chan_t header_error_channel;
  ring_index_t header_error_index;
  logic [RECORD_SEQ_W-1:0] header_error_sequence;
  logic irq_records;
  chan_event_t ring_full_drop;
  chan_event_t bus_error;
  chan_event_t record_done;

  lrx_dma u_dma (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_cfg                  (cfg),
      .i_valid                (token_valid),
      .i_token                (token),
      .o_ready                (token_ready),
      .o_awid                 (awid),
      .o_awaddr               (awaddr),
      .o_awlen                (awlen),
      .o_awsize               (awsize),
      .o_awburst              (awburst),
      .o_awlock               (awlock),
      .o_awcache              (awcache),
      .o_awprot               (awprot),
      .o_awqos                (awqos),
      .o_awvalid              (awvalid),
      .i_awready              (awready),
      .o_wdata                (wdata),
      .o_wstrb                (wstrb),
      .o_wlast                (wlast),
      .o_wvalid               (wvalid),
      .i_wready               (wready),
      .i_bid                  ('0),
      .i_bresp                (bresp),
      .i_bvalid               (bvalid),
      .o_bready               (bready),
      .o_alloc_index          (alloc_index),
      .o_done_index           (done_index),
      .o_dma_idle             (dma_idle),
      .o_header_error         (header_error),
      .o_header_error_channel (header_error_channel),
      .o_header_error_index   (header_error_index),
      .o_header_error_sequence(header_error_sequence),
      .o_irq_records          (irq_records),
      .o_ring_full_drop       (ring_full_drop),
      .o_bus_error            (bus_error),
      .o_record_done          (record_done)
  );

  function automatic logic [AXI_ADDR_W-1:0] ring_base(int channel);
    return AXI_ADDR_W'(32'h4000_0000 + channel * 32'h0010_0000);
  endfunction

  function automatic int channel_of(logic [AXI_ADDR_W-1:0] address);
    return int'((address - 32'h4000_0000) >> 20);
  endfunction

  // Host memory and the AXI slave. Handshakes are taken at the rising edge
  // and the slave's own outputs change at the falling edge.
  aw_mode_e aw_mode = SLAVE_SCHEDULED;
  bit aw_hold = 1'b0;
  bit b_hold = 1'b0;
  bit aw_seen = 1'b0;
  byte unsigned memory[longint];
  logic [AXI_ADDR_W-1:0] burst_address[$];
  int burst_beats[$];
  longint response_due[$];
  int beat_in_burst = 0;
  int aw_accepted = 0;
  int bursts_written = 0;
  int responses = 0;
  int header_order[$];

  assign wready = 1'b1;
  assign bresp  = RESP_OKAY;

  always @(negedge clk) begin
    // A slave may wait for AWVALID before it raises AWREADY
    awready <= (aw_mode == SLAVE_WAITS_FOR_VALID) ? aw_seen : !aw_hold;
    bvalid  <= rst_n && response_due.size() != 0 && response_due[0] <= cycle && !b_hold;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_seen = 1'b0;
    end else begin
      aw_seen = awvalid && !awready;

      if (awvalid && awready) begin
        burst_address.push_back(awaddr);
        burst_beats.push_back(int'(awlen) + 1);
        aw_accepted++;
        if (awaddr[SLOT_OFFSET_W-1:0] == '0) begin
          header_order.push_back(channel_of(awaddr));
        end
      end

      if (wvalid && wready) begin
        if (burst_address.size() == 0) begin
          $display("FAIL: write beat at cycle %0d without an accepted address", cycle);
          errors++;
        end else begin
          longint address;
          address = longint'(burst_address[0]) + beat_in_burst * BEAT_BYTES;
          for (int lane = 0; lane < AXI_STRB_W; lane++) begin
            if (wstrb[lane]) memory[address+lane] = wdata[lane*8+:8];
          end
          beat_in_burst++;
          if (wlast != (beat_in_burst == burst_beats[0])) begin
            $display("FAIL: WLAST at beat %0d of a %0d-beat burst", beat_in_burst, burst_beats[0]);
            errors++;
          end
          if (wlast) begin
            void'(burst_address.pop_front());
            void'(burst_beats.pop_front());
            beat_in_burst = 0;
            bursts_written++;
            response_due.push_back(cycle + RESPONSE_DELAY);
          end
        end
      end

      if (bvalid && bready) begin
        void'(response_due.pop_front());
        responses++;
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog after %0d cycles, %0d write addresses accepted", cycle,
             aw_accepted);
    end
  end

  // Records sent and their expected slot contents
  typedef struct {
    int channel;
    int index;
    int bursts;
    int beats;
    frame_header_t header;
  } record_t;

  record_t records[$];
  int allocated[NUM_CHANNELS];
  logic [31:0] lfsr = 32'h1234_5678;

  function automatic logic [31:0] next_random();
    lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
    return lfsr;
  endfunction

  // Payload bytes are a function of the slot, so the check needs no copy
  function automatic byte unsigned payload_byte(int channel, int index, int offset);
    return 8'((channel * 37 + index * 101 + offset * 7 + (offset >> 8)) & 8'hFF);
  endfunction

  task automatic send(input record_token_t value);
    @(negedge clk);
    token_valid = 1'b1;
    token = value;
    do @(posedge clk); while (!token_ready);
    @(negedge clk);
    token_valid = 1'b0;
    token = '0;
  endtask

  task automatic open_record(input int channel, input int bursts, input int beats);
    record_t record;
    record_token_t value;
    record.channel = channel;
    record.index = allocated[channel];
    record.bursts = bursts;
    record.beats = beats;
    record.header.time_stamp = {next_random(), next_random()};
    record.header.length = LENGTH_W'(bursts * beats * BEAT_BYTES);
    record.header.frame_type = TYPE_W'(next_random());
    record.header.frame_sequence = SEQ_W'(next_random());
    record.header.timing = timing_t'(next_random());
    record.header.frequency = angle_t'(next_random());
    record.header.power[ANTENNA_A] = power_t'(next_random());
    record.header.power[ANTENNA_B] = power_t'(next_random());
    record.header.weights.mask = antenna_mask_t'(1 + next_random() % 3);
    if (record.header.weights.mask == '1) begin
      record.header.weights.shifted = 1'(next_random());
      record.header.weights.shift   = WEIGHT_SHIFT_W'(next_random());
    end
    allocated[channel]++;
    records.push_back(record);
    value = '0;
    value.kind = RECORD_OPEN;
    value.channel = chan_t'(channel);
    value.header = record.header;
    send(value);
  endtask

  task automatic send_burst(input int channel, input int burst, input int bursts, input int beats);
    record_token_t value;
    int index = allocated[channel] - 1;
    for (int beat = 0; beat < beats; beat++) begin
      int offset = HEADER_BYTES + (burst * beats + beat) * BEAT_BYTES;
      value = '0;
      value.kind = RECORD_DATA;
      value.channel = chan_t'(channel);
      value.offset = SLOT_OFFSET_W'(offset);
      value.burst_first = beat == 0;
      value.burst_last = beat == beats - 1;
      value.final_codeword = burst == bursts - 1;
      value.strobe = '1;
      for (int lane = 0; lane < AXI_STRB_W; lane++) begin
        value.data[lane*8+:8] = payload_byte(channel, index, offset + lane);
      end
      send(value);
    end
  endtask

  task automatic close_record(input int channel);
    record_token_t value;
    value = '0;
    value.kind = RECORD_CLOSE;
    value.channel = chan_t'(channel);
    value.status = STATUS_OK;
    send(value);
  endtask

  task automatic wait_done(input int expected[NUM_CHANNELS], input int limit);
    int start = int'(cycle);
    bit done;
    do begin
      @(posedge clk);
      done = 1'b1;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (int'(done_index[channel]) != expected[channel]) done = 1'b0;
      end
      if (int'(cycle) - start > limit) begin
        $display("FAIL: records not complete %0d cycles after the last token, %0d addresses issued",
                 limit, aw_accepted);
        if (aw_accepted == 0) begin
          $display("FAIL: AWVALID never rose, the master waits for AWREADY");
        end
        $fatal(1, "dma_issue: records not complete");
      end
    end while (!done);
  endtask

  function automatic int read_field(longint address, int bytes);
    int value = 0;
    for (int index = bytes - 1; index >= 0; index--) begin
      if (!memory.exists(address + index)) return -1;
      value = (value << 8) | int'(memory[address+index]);
    end
    return value;
  endfunction

  function automatic void expect_field(int channel, int index, string name, longint address,
                                       int bytes, int expected);
    int value = read_field(address, bytes);
    if (value != expected) begin
      $display("FAIL: channel %0d record %0d %s is 0x%0h, expected 0x%0h", channel, index, name,
               value, expected);
      errors++;
    end
  endfunction

  // Slot contents from the record layout of the interface specification
  function automatic void check_records();
    foreach (records[number]) begin
      record_t record = records[number];
      longint slot = longint'(ring_base(
          record.channel
      )) + (record.index % (1 << RING_LOG2)) * SLOT_BYTES;
      int payload = record.bursts * record.beats * BEAT_BYTES;
      expect_field(record.channel, record.index, "time stamp low", slot, 4,
                   int'(record.header.time_stamp[31:0]));
      expect_field(record.channel, record.index, "time stamp high", slot + 4, 4,
                   int'(record.header.time_stamp[63:32]));
      expect_field(record.channel, record.index, "length", slot + 8, 2, int'(record.header.length));
      expect_field(
          record.channel, record.index, "frame type and weight", slot + 10, 1, int'({
          record.header.weights.shifted, record.header.weights.shift, record.header.frame_type}));
      expect_field(record.channel, record.index, "frame sequence", slot + 11, 1,
                   int'(record.header.frame_sequence));
      expect_field(record.channel, record.index, "channel and antennas", slot + 12, 1, int'({
                   2'b00, record.header.weights.mask, 4'(record.channel)}));
      expect_field(record.channel, record.index, "status", slot + 13, 1, 0);
      expect_field(record.channel, record.index, "power A", slot + 14, 2, int'({
                   16'd0, record.header.power[ANTENNA_A]}));
      expect_field(record.channel, record.index, "timing", slot + 16, 2, int'({
                   16'd0, record.header.timing}));
      expect_field(record.channel, record.index, "frequency", slot + 18, 2, int'({
                   16'd0, record.header.frequency}));
      expect_field(record.channel, record.index, "corrected bytes", slot + 20, 2, 0);
      expect_field(record.channel, record.index, "failed codewords", slot + 22, 2, 0);
      expect_field(record.channel, record.index, "payload bytes", slot + 24, 2, payload);
      expect_field(record.channel, record.index, "power B", slot + 26, 2, int'({
                   16'd0, record.header.power[ANTENNA_B]}));
      expect_field(record.channel, record.index, "record sequence", slot + 28, 4, record.index + 1);
      for (int offset = HEADER_BYTES; offset < HEADER_BYTES + payload; offset++) begin
        int value = read_field(slot + offset, 1);
        if (value != int'(payload_byte(record.channel, record.index, offset))) begin
          $display("FAIL: channel %0d record %0d payload byte %0d is 0x%0h", record.channel,
                   record.index, offset, value);
          errors++;
          break;
        end
      end
    end
  endfunction

  task automatic start(input aw_mode_e mode);
    aw_mode = mode;
    cfg = '0;
    cfg.dma_enable = 1'b1;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ring_base[channel] = ring_base(channel);
      cfg.ring_log2_slots[channel] = RING_LOG2_W'(RING_LOG2);
      allocated[channel] = 0;
    end
    token_valid = 1'b0;
    token = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Every channel sends two records while the slave raises AWREADY only in
  // the cycle after it has seen AWVALID, which the AXI rules allow
  task automatic run_wait_for_valid();
    int expected[NUM_CHANNELS];
    start(SLAVE_WAITS_FOR_VALID);
    for (int record = 0; record < 2; record++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) open_record(channel, 3, 4);
      for (int burst = 0; burst < 3; burst++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          send_burst(channel, burst, 3, 4);
        end
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) close_record(channel);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) expected[channel] = 2;
    wait_done(expected, 20000);
    check_records();
    $display("wait_for_valid: %0d addresses, %0d bursts, %0d responses, done in cycle %0d",
             aw_accepted, bursts_written, responses, cycle);
  endtask

  // Four records are answered while the address channel is stalled with the
  // first header, so three headers are ready together when it resumes
  task automatic run_header_order();
    int channels[4] = '{5, 3, 12, 9};
    int expected[NUM_CHANNELS];
    int ready_set[$];
    int previous;
    int order[$];
    start(SLAVE_SCHEDULED);
    b_hold = 1'b1;
    foreach (channels[k]) begin
      open_record(channels[k], 1, 2);
      send_burst(channels[k], 0, 1, 2);
      close_record(channels[k]);
    end
    while (bursts_written < 4) @(posedge clk);
    @(negedge clk);
    aw_hold = 1'b1;
    b_hold  = 1'b0;
    while (responses < 4) @(posedge clk);
    repeat (10) @(posedge clk);
    @(negedge clk);
    aw_hold = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) expected[channel] = 0;
    foreach (channels[k]) expected[channels[k]] = 1;
    wait_done(expected, 2000);
    check_records();

    // Round robin starting after the previous header's channel
    order.push_back(channels[0]);
    previous = channels[0];
    for (int k = 1; k < 4; k++) ready_set.push_back(channels[k]);
    while (ready_set.size() != 0) begin
      for (int step = 1; step <= NUM_CHANNELS; step++) begin
        int candidate = (previous + step) % NUM_CHANNELS;
        int found[$] = ready_set.find_first_index(item) with (item == candidate);
        if (found.size() != 0) begin
          order.push_back(candidate);
          ready_set.delete(found[0]);
          previous = candidate;
          break;
        end
      end
    end
    if (header_order.size() != order.size()) begin
      $display("FAIL: %0d headers issued, expected %0d", header_order.size(), order.size());
      errors++;
    end else begin
      foreach (order[k]) begin
        if (header_order[k] != order[k]) begin
          $display("FAIL: header %0d went to channel %0d, expected channel %0d", k,
                   header_order[k], order[k]);
          errors++;
        end
      end
    end
    $display("header_order: headers issued for channels %p, expected %p", header_order, order);
  endtask

  initial begin
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "wait_for_valid";
    case (scenario)
      "wait_for_valid": run_wait_for_valid();
      "header_order":   run_header_order();
      default: begin
        $display("FAIL: unknown scenario %s", scenario);
        errors++;
      end
    endcase
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
