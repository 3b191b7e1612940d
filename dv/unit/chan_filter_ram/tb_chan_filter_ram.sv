// Channel filter RAM port against the job schedule of the front end's design
// section, cycle by cycle, with the output sample times
module tb_chan_filter_ram;
  import lrx_pkg::*;

  localparam int WORD_SPACING = 14;
  localparam int DECIMATION = 150;
  localparam int OUTPUT_BURSTS = 4;
  localparam int FIRST_JOB = 27;
  localparam int OUTPUT_JOB = 106;
  localparam int PLAIN_JOB = 2;
  localparam int TAPS = 96;
  localparam int DELAY_BASE = 96;
  localparam int DELAY_SLOTS = 16;
  localparam int CHANNEL_WORDS = 128;
  localparam int OUTPUT_DELAY = 133;
  localparam int DRAIN_CYCLES = 6;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef enum int {
    PORT_IDLE,
    PORT_READ,
    PORT_WRITE
  } access_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
  end

  // Device under test
  logic adc_valid = 1'b0;
  adc_word_t [NUM_ANTENNAS-1:0] adc_i = '0;
  adc_word_t [NUM_ANTENNAS-1:0] adc_q = '0;
  frontend_cfg_t cfg;
  logic cf_valid;
  cf_sample_t cf_sample;
  logic input_overrun;

  lrx_frontend u_frontend (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_adc_valid    (adc_valid),
      .i_adc_i        (adc_i),
      .i_adc_q        (adc_q),
      .i_cfg          (cfg),
      .o_cf_valid     (cf_valid),
      .o_cf_sample    (cf_sample),
      .o_input_overrun(input_overrun)
  );

  // RAM port of the channel filter
  logic ram_en;
  logic ram_we;
  logic [$clog2(NUM_CHANNELS*CHANNEL_WORDS)-1:0] ram_addr;

  assign ram_en   = u_frontend.u_chan_filter.u_ram.i_en;
  assign ram_we   = u_frontend.u_chan_filter.u_ram.i_we;
  assign ram_addr = u_frontend.u_chan_filter.u_ram.i_addr;

  // Expected schedule, by cycle
  access_e expected_access[longint];
  int expected_address[longint];
  int expected_channel[longint];
  int expected_period[longint];
  int history_position[NUM_CHANNELS];
  bit seen_token[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] enable_mask;
  int words = 0;
  int checked_accesses = 0;
  int checked_outputs = 0;

  function automatic void expect_access(longint at, access_e access, int channel, int offset);
    if (expected_access.exists(at)) begin
      $display("FAIL: schedule model puts two accesses in cycle %0d", at);
      errors++;
    end
    expected_access[at]  = access;
    expected_address[at] = channel * CHANNEL_WORDS + offset;
  endfunction

  // Jobs of the burst of one decimation word accepted in cycle t
  function automatic void schedule_burst(longint t, int burst);
    bit output_burst = (burst % OUTPUT_BURSTS) == OUTPUT_BURSTS - 1;
    int period = (burst / OUTPUT_BURSTS) % 256;
    int delay_offset = DELAY_BASE + period % DELAY_SLOTS;
    int job = 0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      longint start;
      int position;
      if (!enable_mask[channel]) continue;

      // The first token after reset carries the restart flag
      if (!seen_token[channel]) begin
        history_position[channel] = 0;
        seen_token[channel] = 1'b1;
      end
      position = history_position[channel];
      history_position[channel] = (position + 1) % TAPS;

      start = t + FIRST_JOB + job * (output_burst ? OUTPUT_JOB : PLAIN_JOB);
      expect_access(start + 1, PORT_WRITE, channel, position);
      if (output_burst) begin
        expect_access(start + 2, PORT_READ, channel, delay_offset);
        for (int tap = 0; tap < TAPS; tap++) begin
          expect_access(start + 3 + tap, PORT_READ, channel, (position - tap + TAPS) % TAPS);
        end
        expect_access(start + 3 + TAPS + DRAIN_CYCLES, PORT_WRITE, channel, delay_offset);
        expected_channel[t+OUTPUT_DELAY+job*OUTPUT_JOB] = channel;
        expected_period[t+OUTPUT_DELAY+job*OUTPUT_JOB]  = period;
      end
      job++;
    end
  endfunction

  // Every cycle of the port and every output sample against the schedule
  always @(posedge clk) begin
    if (rst_n) begin
      access_e got;
      access_e want;
      got  = !ram_en ? PORT_IDLE : (ram_we ? PORT_WRITE : PORT_READ);
      want = expected_access.exists(cycle) ? expected_access[cycle] : PORT_IDLE;
      if (got != want) begin
        if (errors < 20) begin
          $display("FAIL: cycle %0d RAM port %s, expected %s", cycle, got.name(), want.name());
        end
        errors++;
      end else if (want != PORT_IDLE) begin
        checked_accesses++;
        if (int'(ram_addr) != expected_address[cycle]) begin
          if (errors < 20) begin
            $display("FAIL: cycle %0d RAM %s of address %0d, expected %0d", cycle, got.name(),
                     ram_addr, expected_address[cycle]);
          end
          errors++;
        end
      end

      if (cf_valid != expected_channel.exists(cycle)) begin
        if (errors < 20) begin
          $display("FAIL: cycle %0d output valid %0d, expected %0d", cycle, cf_valid,
                   expected_channel.exists(cycle));
        end
        errors++;
      end else if (cf_valid) begin
        checked_outputs++;
        if (int'(cf_sample.channel) != expected_channel[cycle] ||
            int'(cf_sample.period) != expected_period[cycle]) begin
          $display("FAIL: cycle %0d output of channel %0d period %0d, expected %0d and %0d", cycle,
                   cf_sample.channel, cf_sample.period, expected_channel[cycle],
                   expected_period[cycle]);
          errors++;
        end
      end
      if (input_overrun) begin
        $display("FAIL: cycle %0d input overrun at the nominal word spacing", cycle);
        errors++;
      end
    end
  end

  // One ADC word every WORD_SPACING cycles, plus a few cycles now and then
  logic [31:0] lfsr = 32'hACE1_2468;

  function automatic logic [31:0] next_random();
    lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
    return lfsr;
  endfunction

  task automatic run(input int total_words);
    while (words < total_words) begin
      logic [31:0] value = next_random();
      logic [31:0] value_b = next_random();
      @(negedge clk);
      adc_valid = 1'b1;
      adc_i[ANTENNA_A] = ADC_W'(value[15:0]);
      adc_q[ANTENNA_A] = ADC_W'(value[31:16]);
      adc_i[ANTENNA_B] = ADC_W'(value_b[15:0]);
      adc_q[ANTENNA_B] = ADC_W'(value_b[31:16]);
      if (words % DECIMATION == DECIMATION - 1) begin
        schedule_burst(cycle, words / DECIMATION);
      end
      words++;
      @(negedge clk);
      adc_valid = 1'b0;
      repeat (WORD_SPACING - 2 + int'(next_random() % 3)) @(negedge clk);
    end
    repeat (4 * DECIMATION * WORD_SPACING) @(negedge clk);
  endtask

  initial begin
    logic [31:0] mask;
    logic [31:0] antenna_b_mask;
    int total_words;
    if (!$value$plusargs("mask=%h", mask)) mask = 32'hFFFF;
    if (!$value$plusargs("antenna_b=%h", antenna_b_mask)) antenna_b_mask = '0;
    if (!$value$plusargs("words=%d", total_words)) total_words = 40 * DECIMATION;
    enable_mask = NUM_CHANNELS'(mask);
    cfg = '0;
    cfg.enable = enable_mask;
    cfg.antenna_enable[ANTENNA_A] = enable_mask;
    cfg.antenna_enable[ANTENNA_B] = enable_mask & NUM_CHANNELS'(antenna_b_mask);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.phase_increment[channel] = next_random();
      seen_token[channel] = 1'b0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    run(total_words);

    if (checked_outputs == 0 || checked_accesses == 0) begin
      $display("FAIL: nothing was checked");
      errors++;
    end
    $display(
        "chan_filter_ram: mask %04h, antenna B %04h, %0d words, %0d RAM accesses and %0d outputs checked",
        enable_mask, cfg.antenna_enable[ANTENNA_B], words, checked_accesses, checked_outputs);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
