// Register block alone: write-one-to-clear, ring register refusal, counter clear,
// canceller settings, the retune pulse and unaligned addresses
module tb_lrx_regs;
  import lrx_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;

  // Register map of the Interface specification
  localparam logic [11:0] DMA_CTRL = 12'h008;
  localparam logic [11:0] DMA_STATUS = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h030;
  localparam logic [11:0] IRQ_ENABLE = 12'h034;
  localparam logic [11:0] HDR_ERR = 12'h040;
  localparam logic [11:0] ERASURE_CTRL = 12'h04C;
  localparam logic [11:0] CANCEL_STEP = 12'h050;
  localparam logic [11:0] CANCEL_STATUS = 12'h054;
  localparam logic [11:0] PHASE_INC_0 = 12'h100;
  localparam logic [11:0] CANCEL_CTRL_0 = 12'h140;
  localparam logic [11:0] CHANNEL_STRIDE = 12'h004;
  localparam logic [11:0] UNMAPPED_AFTER_CANCEL = 12'h180;
  localparam logic [11:0] RING_BASE_0 = 12'h200;
  localparam logic [11:0] RING_SIZE_0 = 12'h204;
  localparam logic [11:0] RING_FREE_0 = 12'h208;
  localparam logic [11:0] RING_DONE_0 = 12'h210;
  localparam logic [11:0] RING_STRIDE = 12'h020;
  localparam logic [11:0] CNT_BURSTS_0 = 12'h400;
  localparam logic [11:0] CNT_LOCKS_0 = 12'h404;
  localparam logic [11:0] COUNTER_STRIDE = 12'h040;
  localparam logic [11:0] LAST_SINGLE = 12'h054;
  localparam int RING_REGISTERS = 5;
  localparam int COUNTERS = 12;
  localparam int TESTED_CHANNELS[4] = '{0, 1, 2, 15};
  localparam logic [31:0] IRQ_RECORDS = 32'h1;
  localparam logic [31:0] IRQ_BUS_ERROR = 32'h4;
  localparam logic [31:0] IRQ_INPUT_OVERRUN = 32'h8;
  localparam int MAX_LOG2_SLOTS = 8;

  // Reset values and fields of the register description
  localparam logic [31:0] ERASURE_CTRL_RESET = 32'h0000_0420;
  localparam logic [31:0] CANCEL_STEP_RESET = 32'h0000_0A04;
  localparam logic [31:0] CANCEL_STEP_FIELDS = 32'h0000_1F1F;
  localparam logic [31:0] CANCEL_STATUS_FIELDS = 32'h0000_FFFF;
  localparam logic [31:0] CANCEL_CTRL_FIELDS = 32'h0000_00F1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [APB_DATA_W/8-1:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  frontend_cfg_t frontend_cfg;
  backend_cfg_t backend_cfg;
  backend_events_t events = '0;
  backend_status_t status = '0;
  logic input_overrun = 1'b0;
  logic irq;

  lrx_regs u_regs (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (3'd0),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_frontend_cfg(frontend_cfg),
      .o_backend_cfg (backend_cfg),
      .i_events      (events),
      .i_status      (status),
      .i_input_overrun(input_overrun),
      .o_irq         (irq)
  );

  // Retune pulses seen at the falling edges, against the PHASE_INC writes made
  int retune_pulses = 0;
  int phase_writes = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      retune_pulses += $countones(backend_cfg.retune);
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
    end
  end

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL: %s (cycle %0d)", what, cycle);
    end
  endfunction

  // APB transfers. Inputs change at the falling edge and the completer's
  // outputs are read at the rising edge that ends the access cycle.
  task automatic setup_cycle(logic write, logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
  endtask

  task automatic access_cycle(output logic [31:0] data, output logic error);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready, $sformatf("PREADY low in the access cycle at 0x%03h", paddr));
    data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] address, logic [31:0] data, output logic error);
    logic [31:0] unused;
    setup_cycle(1'b1, address, data, 4'hF);
    access_cycle(unused, error);
  endtask

  task automatic apb_read(logic [11:0] address, output logic [31:0] data);
    logic error;
    setup_cycle(1'b0, address, '0, 4'h0);
    access_cycle(data, error);
    check(!error, $sformatf("PSLVERR on a read of 0x%03h", address));
  endtask

  task automatic expect_write(logic [11:0] address, logic [31:0] data, bit refused, string what);
    logic error;
    apb_write(address, data, error);
    check(error == refused, $sformatf("%s: write of 0x%0h to 0x%03h %s, expected %s", what, data,
                                      address, error ? "refused" : "taken",
                                      refused ? "refused" : "taken"));
  endtask

  task automatic expect_read(logic [11:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(address, data);
    check(data == expected, $sformatf("%s: 0x%03h reads 0x%0h, expected 0x%0h", what, address, data,
                                      expected));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One-cycle event pulses, driven from a falling edge to the next
  task automatic burst_start(chan_t channel);
    @(negedge clk);
    events.burst_start = '{valid: 1'b1, channel: channel};
    @(negedge clk);
    events.burst_start = '0;
  endtask

  task automatic overrun_pulse();
    @(negedge clk);
    input_overrun = 1'b1;
    @(negedge clk);
    input_overrun = 1'b0;
  endtask

  task automatic records_pulse();
    @(negedge clk);
    status.irq_records = 1'b1;
    @(negedge clk);
    status.irq_records = 1'b0;
  endtask

  // Interrupt status, write one to clear
  task automatic interrupts();
    logic error;
    expect_read(IRQ_STATUS, '0, "IRQ_STATUS after reset");
    overrun_pulse();
    idle(1);
    expect_read(IRQ_STATUS, IRQ_INPUT_OVERRUN, "IRQ_STATUS after an input overrun");
    records_pulse();
    idle(1);
    expect_read(IRQ_STATUS, IRQ_INPUT_OVERRUN | IRQ_RECORDS, "IRQ_STATUS after a records interrupt");

    expect_write(IRQ_STATUS, IRQ_INPUT_OVERRUN, 1'b0, "IRQ_STATUS clear");
    expect_read(IRQ_STATUS, IRQ_RECORDS, "IRQ_STATUS with INPUT_OVERRUN cleared");
    expect_write(IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS write of zeros");
    expect_read(IRQ_STATUS, IRQ_RECORDS, "IRQ_STATUS after a write of zeros");
    expect_write(IRQ_STATUS, IRQ_RECORDS | IRQ_BUS_ERROR, 1'b0, "IRQ_STATUS clear");
    expect_read(IRQ_STATUS, '0, "IRQ_STATUS with every bit cleared");

    // A new event in the access cycle of the clear wins
    overrun_pulse();
    idle(1);
    setup_cycle(1'b1, IRQ_STATUS, IRQ_INPUT_OVERRUN, 4'hF);
    input_overrun = 1'b1;
    begin
      logic [31:0] unused;
      access_cycle(unused, error);
    end
    input_overrun = 1'b0;
    expect_read(IRQ_STATUS, IRQ_INPUT_OVERRUN, "IRQ_STATUS cleared with a new overrun in the access cycle");

    // The interrupt line follows the enabled bits
    expect_write(IRQ_ENABLE, IRQ_INPUT_OVERRUN, 1'b0, "IRQ_ENABLE");
    idle(2);
    check(irq, "o_irq low with INPUT_OVERRUN set and enabled");
    expect_write(IRQ_STATUS, IRQ_INPUT_OVERRUN, 1'b0, "IRQ_STATUS clear");
    idle(2);
    check(!irq, "o_irq high with IRQ_STATUS clear");
    expect_read(IRQ_STATUS, '0, "IRQ_STATUS at the end");
  endtask

  // Ring registers: refused while the DMA is enabled or not yet idle, and
  // RING_SIZE above 8 is refused
  task automatic ring_registers();
    logic [11:0] size = RING_SIZE_0 + 3 * RING_STRIDE;
    logic [11:0] base = RING_BASE_0 + 3 * RING_STRIDE;

    status.dma_idle = 1'b1;
    expect_read(DMA_STATUS, 32'h1, "DMA_STATUS with the DMA disabled");
    expect_write(size, 32'd5, 1'b0, "RING_SIZE(3) with the DMA idle");
    expect_read(size, 32'd5, "RING_SIZE(3)");
    expect_write(size, 32'(MAX_LOG2_SLOTS + 1), 1'b1, "RING_SIZE(3) above 8");
    expect_read(size, 32'd5, "RING_SIZE(3) after a refused write");
    expect_write(size, 32'(MAX_LOG2_SLOTS), 1'b0, "RING_SIZE(3) of 8");
    expect_read(size, 32'(MAX_LOG2_SLOTS), "RING_SIZE(3)");
    expect_write(size, 32'h15, 1'b1, "RING_SIZE(3) with a bit above LOG2_SLOTS");
    expect_read(size, 32'(MAX_LOG2_SLOTS), "RING_SIZE(3) after a refused write");
    expect_write(base, 32'h4000_0800, 1'b0, "RING_BASE(3) 2 KB aligned");
    expect_write(base, 32'h4000_0804, 1'b1, "RING_BASE(3) not 2 KB aligned");
    expect_read(base, 32'h4000_0800, "RING_BASE(3) after a refused write");

    expect_write(DMA_CTRL, 32'h1, 1'b0, "DMA_CTRL enable");
    expect_write(size, 32'd2, 1'b1, "RING_SIZE(3) with the DMA enabled");
    expect_write(base, 32'h4001_0000, 1'b1, "RING_BASE(3) with the DMA enabled");
    expect_read(size, 32'(MAX_LOG2_SLOTS), "RING_SIZE(3) after a write with the DMA enabled");
    expect_read(base, 32'h4000_0800, "RING_BASE(3) after a write with the DMA enabled");

    // Disabled but busy, then in the transfer right after the disable
    expect_write(DMA_CTRL, 32'h0, 1'b0, "DMA_CTRL disable");
    expect_write(size, 32'd2, 1'b1, "RING_SIZE(3) in the transfer after the disable");
    idle(8);
    status.dma_idle = 1'b0;
    expect_write(size, 32'd2, 1'b1, "RING_SIZE(3) with the DMA disabled and busy");
    status.dma_idle = 1'b1;
    expect_write(size, 32'd2, 1'b0, "RING_SIZE(3) with the DMA disabled and idle");
    expect_read(size, 32'd2, "RING_SIZE(3)");
  endtask

  // Counters: a read returns the count and clears it, and an event in the
  // setup or access cycle of the read is kept
  task automatic counters();
    logic [11:0] bursts = CNT_BURSTS_0 + 2 * COUNTER_STRIDE;
    logic [11:0] other = CNT_BURSTS_0 + 5 * COUNTER_STRIDE;

    expect_read(bursts, '0, "CNT_BURSTS(2) after reset");
    repeat (3) burst_start(chan_t'(2));
    burst_start(chan_t'(5));
    idle(1);
    expect_read(bursts, 32'd3, "CNT_BURSTS(2) after three burst starts");
    expect_read(bursts, 32'd0, "CNT_BURSTS(2) read again");
    expect_read(other, 32'd1, "CNT_BURSTS(5), another channel");
    expect_read(CNT_LOCKS_0 + 2 * COUNTER_STRIDE, 32'd0, "CNT_LOCKS(2), another counter");

    // Events on the counter in the setup and in the access cycle of its read
    burst_start(chan_t'(2));
    idle(1);
    begin
      logic [31:0] data;
      logic error;
      setup_cycle(1'b0, bursts, '0, 4'h0);
      events.burst_start = '{valid: 1'b1, channel: chan_t'(2)};
      @(negedge clk);
      penable = 1'b1;
      @(posedge clk);
      data = prdata;
      error = pslverr;
      @(negedge clk);
      events.burst_start = '0;
      psel = 1'b0;
      penable = 1'b0;
      check(!error && data == 32'd1, $sformatf(
            "CNT_BURSTS(2) read with events in its setup and access cycles: 0x%0h, expected 1", data));
    end
    expect_read(bursts, 32'd2, "CNT_BURSTS(2) keeps the two events of the read");
    expect_read(bursts, 32'd0, "CNT_BURSTS(2) read again");

    // Events on another channel during the read are not carried over
    setup_cycle(1'b0, bursts, '0, 4'h0);
    events.burst_start = '{valid: 1'b1, channel: chan_t'(5)};
    begin
      logic [31:0] data;
      logic error;
      access_cycle(data, error);
      events.burst_start = '0;
      check(!error && data == 32'd0, $sformatf("CNT_BURSTS(2) read: 0x%0h, expected 0", data));
    end
    expect_read(bursts, 32'd0, "CNT_BURSTS(2) after a read with events on channel 5");
    expect_read(other, 32'd2, "CNT_BURSTS(5) after its two events");
  endtask

  function automatic logic [11:0] phase_address(int channel);
    return PHASE_INC_0 + 12'(channel) * CHANNEL_STRIDE;
  endfunction

  function automatic logic [11:0] control_address(int channel);
    return CANCEL_CTRL_0 + 12'(channel) * CHANNEL_STRIDE;
  endfunction

  // Reset for the given number of clock edges, then a transfer whose setup
  // cycle is the first cycle after reset
  task automatic reset_then_access(logic write, logic [11:0] address, logic [31:0] data,
                                   output logic [31:0] read_data, input int reset_cycles = 5);
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle(reset_cycles - 1);
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, $sformatf("transfer to 0x%03h in the first cycle after reset: PREADY %0b PSLVERR %0b",
                                        address, pready, pslverr));
    read_data = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Reset values of the erasure and canceller registers, read and at the outputs
  task automatic reset_values(string when);
    expect_read(ERASURE_CTRL, ERASURE_CTRL_RESET, {"ERASURE_CTRL ", when});
    expect_read(CANCEL_STEP, CANCEL_STEP_RESET, {"CANCEL_STEP ", when});
    expect_read(CANCEL_STATUS, '0, {"CANCEL_STATUS ", when});
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_read(control_address(ch), '0, $sformatf("CANCEL_CTRL(%0d) %s", ch, when));
      expect_read(phase_address(ch), '0, $sformatf("PHASE_INC(%0d) %s", ch, when));
    end
    check(!backend_cfg.erasure_enable && backend_cfg.erasure_threshold == 4'd2
          && backend_cfg.erasure_max == 3'd4, {"erasure settings at the outputs ", when});
    check(backend_cfg.cancel_fast == 5'd4 && backend_cfg.cancel_slow == 5'd10,
          $sformatf("canceller steps %0d and %0d at the outputs %s, expected 4 and 10",
                    backend_cfg.cancel_fast, backend_cfg.cancel_slow, when));
    check(backend_cfg.cancel_enable == '0 && backend_cfg.cancel_source == '0
          && backend_cfg.retune == '0, {"canceller enables, sources or retune set ", when});
  endtask

  // CANCEL_STEP: both fields, byte strobes and bits outside the fields
  task automatic cancel_steps();
    expect_write(CANCEL_STEP, 32'hFFFF_FFFF, 1'b0, "CANCEL_STEP all ones");
    expect_read(CANCEL_STEP, CANCEL_STEP_FIELDS, "CANCEL_STEP after all ones");
    check(backend_cfg.cancel_fast == 5'h1F && backend_cfg.cancel_slow == 5'h1F,
          "canceller steps at the outputs after all ones");
    expect_write(CANCEL_STEP, 32'h0, 1'b0, "CANCEL_STEP zero");
    expect_read(CANCEL_STEP, 32'h0, "CANCEL_STEP after zero");

    apb_write_strobed(CANCEL_STEP, 32'hE0E0_0C03, 4'h1);
    expect_read(CANCEL_STEP, 32'h0000_0003, "CANCEL_STEP after a write of byte 0");
    apb_write_strobed(CANCEL_STEP, 32'hE0E0_0C1E, 4'h2);
    expect_read(CANCEL_STEP, 32'h0000_0C03, "CANCEL_STEP after a write of byte 1");
    apb_write_strobed(CANCEL_STEP, 32'hFFFF_FFFF, 4'hC);
    expect_read(CANCEL_STEP, 32'h0000_0C03, "CANCEL_STEP after a write of bytes 2 and 3");
    check(backend_cfg.cancel_fast == 5'd3 && backend_cfg.cancel_slow == 5'd12, $sformatf(
          "canceller steps at the outputs %0d and %0d, expected 3 and 12", backend_cfg.cancel_fast,
          backend_cfg.cancel_slow));

    expect_write(CANCEL_STEP, CANCEL_STEP_RESET, 1'b0, "CANCEL_STEP back to its reset value");
  endtask

  // CANCEL_CTRL of every channel, its fields and strobes, and its neighbours
  task automatic cancel_controls();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      logic [31:0] data = 32'hA5A5_A50E | 32'(15 - ch) << 4 | 32'(ch % 3 == 0);
      expect_write(control_address(ch), data, 1'b0, $sformatf("CANCEL_CTRL(%0d)", ch));
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      logic [31:0] expected = 32'(15 - ch) << 4 | 32'(ch % 3 == 0);
      expect_read(control_address(ch), expected, $sformatf("CANCEL_CTRL(%0d)", ch));
      check(backend_cfg.cancel_enable[ch] == (ch % 3 == 0) && backend_cfg.cancel_source[ch] == chan_t'(15 - ch),
            $sformatf("channel %0d: enable %0b source %0d at the outputs", ch, backend_cfg.cancel_enable[ch],
                      backend_cfg.cancel_source[ch]));
      expect_read(phase_address(ch), '0, $sformatf("PHASE_INC(%0d) after the CANCEL_CTRL writes", ch));
    end

    apb_write_strobed(control_address(4), 32'h0000_0031, 4'hE);
    expect_read(control_address(4), 32'h0000_00B0, "CANCEL_CTRL(4) after a write without byte 0");
    apb_write_strobed(control_address(4), 32'hFFFF_FF31, 4'h1);
    expect_read(control_address(4), 32'h0000_0031, "CANCEL_CTRL(4) after a write of byte 0");
    expect_read(control_address(3), 32'h0000_00C1, "CANCEL_CTRL(3) after writes to CANCEL_CTRL(4)");
    expect_read(control_address(5), 32'h0000_00A0, "CANCEL_CTRL(5) after writes to CANCEL_CTRL(4)");

    expect_write(UNMAPPED_AFTER_CANCEL, 32'h1, 1'b1, "first address after CANCEL_CTRL");

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expect_write(control_address(ch), '0, 1'b0, $sformatf("CANCEL_CTRL(%0d) back to zero", ch));
    end
    check(backend_cfg.cancel_enable == '0 && backend_cfg.cancel_source == '0,
          "canceller enables or sources set after clearing every CANCEL_CTRL");
  endtask

  task automatic apb_write_strobed(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] unused;
    logic error;
    setup_cycle(1'b1, address, data, strobe);
    access_cycle(unused, error);
    check(!error, $sformatf("PSLVERR on a write of 0x%0h strobe 0x%0h to 0x%03h", data, strobe, address));
  endtask

  // One-cycle saturation event
  task automatic saturation(chan_t channel);
    @(negedge clk);
    events.cancel_saturation = '{valid: 1'b1, channel: channel};
    @(negedge clk);
    events.cancel_saturation = '0;
  endtask

  // W1C of CANCEL_STATUS with a saturation on `channel` one cycle before the
  // access cycle (offset -1), in it (0) or one cycle after it (1)
  task automatic clear_against_saturation(logic [31:0] clear, chan_t channel, int offset);
    chan_event_t event_on;
    event_on = '{valid: 1'b1, channel: channel};
    setup_cycle(1'b1, CANCEL_STATUS, clear, 4'hF);
    events.cancel_saturation = offset == -1 ? event_on : '0;
    @(negedge clk);
    events.cancel_saturation = offset == 0 ? event_on : '0;
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, "CANCEL_STATUS clear not completed cleanly");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    events.cancel_saturation = offset == 1 ? event_on : '0;
    @(negedge clk);
    events.cancel_saturation = '0;
  endtask

  // CANCEL_STATUS: sticky per channel, write one to clear byte by byte, and a
  // saturation in the cycle of the clear wins
  task automatic cancel_status();
    saturation(chan_t'(3));
    saturation(chan_t'(12));
    saturation(chan_t'(3));
    idle(1);
    expect_read(CANCEL_STATUS, 32'h0000_1008, "CANCEL_STATUS after saturations on channels 3 and 12");
    idle(50);
    expect_read(CANCEL_STATUS, 32'h0000_1008, "CANCEL_STATUS 50 cycles later and after a read");
    check(backend_cfg.retune == '0 && !irq, "retune or interrupt after saturations");

    expect_write(CANCEL_STATUS, 32'h0, 1'b0, "CANCEL_STATUS write of zeros");
    expect_read(CANCEL_STATUS, 32'h0000_1008, "CANCEL_STATUS after a write of zeros");
    expect_write(CANCEL_STATUS, 32'hFFFF_0000, 1'b0, "CANCEL_STATUS write of ones above the field");
    expect_read(CANCEL_STATUS, 32'h0000_1008, "CANCEL_STATUS after ones above the field");
    apb_write_strobed(CANCEL_STATUS, 32'hFFFF_FFFF, 4'h1);
    expect_read(CANCEL_STATUS, 32'h0000_1000, "CANCEL_STATUS after clearing byte 0 alone");
    apb_write_strobed(CANCEL_STATUS, 32'hFFFF_FFFF, 4'hD);
    expect_read(CANCEL_STATUS, 32'h0000_1000, "CANCEL_STATUS after a clear without byte 1");
    apb_write_strobed(CANCEL_STATUS, 32'h0000_1000, 4'h2);
    expect_read(CANCEL_STATUS, 32'h0, "CANCEL_STATUS after clearing byte 1");

    // Every channel sets its own bit
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      saturation(chan_t'(ch));
      idle(1);
      expect_read(CANCEL_STATUS, 32'(1) << ch, $sformatf("CANCEL_STATUS after a saturation on channel %0d", ch));
      expect_write(CANCEL_STATUS, 32'(1) << ch, 1'b0, $sformatf("CANCEL_STATUS clear of channel %0d", ch));
    end
    expect_read(CANCEL_STATUS, 32'h0, "CANCEL_STATUS after clearing each channel");

    // A saturation in the access cycle of the clear wins. One cycle earlier
    // the clear removes it, one cycle later it stays.
    saturation(chan_t'(5));
    idle(1);
    clear_against_saturation(32'h0000_0020, chan_t'(5), 0);
    expect_read(CANCEL_STATUS, 32'h0000_0020, "CANCEL_STATUS cleared with a saturation in the access cycle");
    expect_write(CANCEL_STATUS, 32'h0000_0020, 1'b0, "CANCEL_STATUS clear of channel 5");
    clear_against_saturation(32'h0000_0020, chan_t'(5), -1);
    expect_read(CANCEL_STATUS, 32'h0, "CANCEL_STATUS cleared with a saturation in the setup cycle");
    clear_against_saturation(32'h0000_0020, chan_t'(5), 1);
    expect_read(CANCEL_STATUS, 32'h0000_0020, "CANCEL_STATUS with a saturation after the clear");
    clear_against_saturation(32'h0000_0020, chan_t'(9), 0);
    expect_read(CANCEL_STATUS, 32'h0000_0200,
                "CANCEL_STATUS cleared with a saturation on another channel in the access cycle");

    // A read returns the value of its setup cycle
    begin
      logic [31:0] data;
      logic error;
      setup_cycle(1'b0, CANCEL_STATUS, '0, 4'h0);
      events.cancel_saturation = '{valid: 1'b1, channel: chan_t'(14)};
      access_cycle(data, error);
      events.cancel_saturation = '0;
      check(!error && data == 32'h0000_0200, $sformatf(
            "CANCEL_STATUS read with a saturation in its setup cycle: 0x%0h, expected 0x200", data));
    end
    expect_read(CANCEL_STATUS, 32'h0000_4200, "CANCEL_STATUS after the saturation during the read");
    expect_write(CANCEL_STATUS, 32'hFFFF_FFFF, 1'b0, "CANCEL_STATUS clear of every bit");
    expect_read(CANCEL_STATUS, 32'h0, "CANCEL_STATUS at the end");
  endtask

  // PHASE_INC write with its retune pulse, checked at the falling edges: none
  // in the access cycle, exactly this channel's in the next, none after
  task automatic phase_write(int channel, logic [31:0] data, logic [3:0] strobe, logic [31:0] expected);
    string what = $sformatf("PHASE_INC(%0d) write of 0x%0h strobe 0x%0h", channel, data, strobe);
    setup_cycle(1'b1, phase_address(channel), data, strobe);
    check(backend_cfg.retune == '0, {what, ": retune in the setup cycle"});
    @(negedge clk);
    penable = 1'b1;
    check(backend_cfg.retune == '0, {what, ": retune in the access cycle"});
    @(posedge clk);
    check(pready && !pslverr, {what, ": not completed cleanly"});
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    phase_writes++;
    check(backend_cfg.retune == chan_mask_t'(1) << channel, $sformatf(
          "%s: retune 0x%04h in the next cycle, expected 0x%04h", what, backend_cfg.retune,
          chan_mask_t'(1) << channel));
    check(backend_cfg.phase_increment[channel] == expected && frontend_cfg.phase_increment[channel] == expected,
          $sformatf("%s: phase increments 0x%0h and 0x%0h at the outputs, expected 0x%0h", what,
                    backend_cfg.phase_increment[channel], frontend_cfg.phase_increment[channel], expected));
    @(negedge clk);
    check(backend_cfg.retune == '0, {what, ": retune longer than one cycle"});
  endtask

  // Retune: the channel it names, writes of the same value and without
  // strobes, back-to-back writes, and no pulse from anything else
  task automatic retune_pulses_check();
    logic [31:0] value[NUM_CHANNELS];

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      value[ch] = 32'h1357_0000 + 32'(ch) * 32'h0101_0123;
      phase_write(ch, value[ch], 4'hF, value[ch]);
    end
    for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) begin
      expect_read(phase_address(ch), value[ch], $sformatf("PHASE_INC(%0d)", ch));
    end

    phase_write(6, value[6], 4'hF, value[6]);
    phase_write(6, 32'hFFFF_FFFF, 4'h0, value[6]);
    phase_write(6, 32'hAB00_0000, 4'h8, {8'hAB, value[6][23:0]});
    expect_read(phase_address(6), {8'hAB, value[6][23:0]}, "PHASE_INC(6) after a write of byte 3");

    // Back to back, the second setup cycle in the cycle after the first access
    setup_cycle(1'b1, phase_address(2), 32'h2222_2222, 4'hF);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, "first of two back-to-back PHASE_INC writes");
    @(negedge clk);
    phase_writes++;
    check(backend_cfg.retune == chan_mask_t'(1) << 2, $sformatf(
          "retune 0x%04h after the first back-to-back write, expected channel 2", backend_cfg.retune));
    penable = 1'b0;
    paddr = phase_address(9);
    pwdata = 32'h9999_9999;
    @(negedge clk);
    penable = 1'b1;
    check(backend_cfg.retune == '0, "retune in the access cycle of the second back-to-back write");
    @(posedge clk);
    check(pready && !pslverr, "second of two back-to-back PHASE_INC writes");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    phase_writes++;
    check(backend_cfg.retune == chan_mask_t'(1) << 9, $sformatf(
          "retune 0x%04h after the second back-to-back write, expected channel 9", backend_cfg.retune));
    @(negedge clk);
    check(backend_cfg.retune == '0, "retune after the back-to-back writes");

    // Other transfers never pulse
    begin
      int pulses_before = retune_pulses;
      logic [31:0] data;
      apb_read(phase_address(9), data);
      check(data == 32'h9999_9999, "PHASE_INC(9) after the back-to-back writes");
      expect_write(control_address(9), 32'h0000_0021, 1'b0, "CANCEL_CTRL(9)");
      expect_write(CANCEL_STEP, CANCEL_STEP_RESET, 1'b0, "CANCEL_STEP");
      expect_write(UNMAPPED_AFTER_CANCEL, 32'h0, 1'b1, "first address after CANCEL_CTRL");
      expect_write(control_address(9), 32'h0, 1'b0, "CANCEL_CTRL(9)");
      idle(2);
      check(retune_pulses == pulses_before, $sformatf("%0d retune pulses from transfers other than PHASE_INC writes",
                                               retune_pulses - pulses_before));
    end

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      phase_write(ch, '0, 4'hF, '0);
    end
  endtask

  // A PHASE_INC write in the first cycle after reset pulses like any other
  task automatic retune_after_reset();
    logic [31:0] unused;
    reset_then_access(1'b1, phase_address(11), 32'hCAFE_F00D, unused);
    phase_writes++;
    check(backend_cfg.retune == chan_mask_t'(1) << 11, $sformatf(
          "retune 0x%04h after a PHASE_INC(11) write in the first cycle after reset", backend_cfg.retune));
    @(negedge clk);
    check(backend_cfg.retune == '0, "retune longer than one cycle after reset");
    expect_read(phase_address(11), 32'hCAFE_F00D, "PHASE_INC(11) written in the first cycle after reset");
    phase_write(11, '0, 4'hF, '0);
  endtask

  task automatic expect_strobed_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe, bit refused,
                                      string what);
    logic [31:0] unused;
    logic error;
    setup_cycle(1'b1, address, data, strobe);
    access_cycle(unused, error);
    check(error == refused, $sformatf("%s: write of 0x%0h strobe 0x%0h to 0x%03h %s, expected %s", what, data, strobe,
                                      address, error ? "refused" : "taken", refused ? "refused" : "taken"));
  endtask

  task automatic sync_lock(chan_t channel);
    @(negedge clk);
    events.sync_lock = '{valid: 1'b1, channel: channel};
    @(negedge clk);
    events.sync_lock = '0;
  endtask

  function automatic logic [11:0] ring_address(logic [11:0] first, int channel);
    return first + 12'(channel) * RING_STRIDE;
  endfunction

  // RING_FREE from `start` by a strobed write, judged on the value it leaves
  task automatic free_case(int channel, logic [15:0] start, logic [31:0] data, logic [3:0] strobe, bit refused);
    logic [11:0] address = ring_address(RING_FREE_0, channel);
    logic [31:0] lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    logic [15:0] after = refused ? start : 16'((32'(start) & ~lanes) | (data & lanes));
    string what = $sformatf("RING_FREE(%0d) from 0x%04h", channel, start);
    expect_write(address, 32'(start), 1'b0, what);
    expect_strobed_write(address, data, strobe, refused, what);
    expect_read(address, 32'(after), $sformatf("%s after 0x%0h strobe 0x%0h", what, data, strobe));
  endtask

  // Strobed ring writes. RING_FREE is judged on the value after the write,
  // RING_BASE and RING_SIZE on the data as driven.
  task automatic strobed_ring_writes();
    logic [11:0] base = ring_address(RING_BASE_0, 6);
    logic [11:0] size = ring_address(RING_SIZE_0, 6);
    logic [11:0] free = ring_address(RING_FREE_0, 6);

    status.dma_idle = 1'b1;
    expect_read(DMA_CTRL, '0, "DMA_CTRL before the strobed ring writes");
    expect_read(ring_address(RING_DONE_0, 0), '0, "RING_DONE(0)");

    // RING_DONE at zero
    free_case(0, 16'h8005, 32'h0000_0000, 4'b0010, 1'b1);
    free_case(0, 16'h0000, 32'h0000_0100, 4'b0001, 1'b0);
    free_case(0, 16'h8005, 32'h0000_0007, 4'b0001, 1'b0);
    free_case(0, 16'h0000, 32'h0000_8005, 4'b0001, 1'b1);
    free_case(0, 16'h8005, 32'h0000_0009, 4'b1100, 1'b0);
    free_case(0, 16'h0000, 32'h0000_0001, 4'b0000, 1'b0);
    free_case(0, 16'hFF00, 32'h0000_7F80, 4'b0010, 1'b1);

    // RING_DONE at 0x1234
    status.done_index[4] = 16'h1234;
    expect_read(ring_address(RING_DONE_0, 4), 32'h1234, "RING_DONE(4)");
    free_case(4, 16'h1234, 32'h0000_0035, 4'b0001, 1'b1);
    free_case(4, 16'h1234, 32'h0000_0033, 4'b0001, 1'b0);
    free_case(4, 16'h1234, 32'h0000_9300, 4'b0010, 1'b0);
    free_case(4, 16'h1234, 32'h0000_1300, 4'b0010, 1'b1);
    free_case(4, 16'h1234, 32'h0000_1235, 4'b1100, 1'b0);
    free_case(4, 16'h1233, 32'h0000_1240, 4'b0000, 1'b0);
    expect_write(ring_address(RING_FREE_0, 4), 32'h0000_1234, 1'b0, "RING_FREE(4) at RING_DONE");
    status.done_index[4] = '0;

    // Driven data out of range, whatever the strobes
    expect_write(base, 32'h4000_0800, 1'b0, "RING_BASE(6)");
    expect_write(size, 32'd5, 1'b0, "RING_SIZE(6)");
    expect_write(free, 32'h0000_8123, 1'b0, "RING_FREE(6)");
    expect_strobed_write(base, 32'h4001_0004, 4'b1100, 1'b1, "RING_BASE(6) unaligned, low bytes off");
    expect_strobed_write(base, 32'h0000_0400, 4'b0000, 1'b1, "RING_BASE(6) unaligned, no strobe");
    expect_strobed_write(base, 32'h7FFF_FC01, 4'b1000, 1'b1, "RING_BASE(6) unaligned, byte 3 alone");
    expect_strobed_write(size, 32'h0000_0009, 4'b0010, 1'b1, "RING_SIZE(6) of 9, byte 1 alone");
    expect_strobed_write(size, 32'h0000_0103, 4'b0001, 1'b1, "RING_SIZE(6) of 0x103, byte 0 alone");
    expect_strobed_write(size, 32'h0000_000C, 4'b0000, 1'b1, "RING_SIZE(6) of 12, no strobe");
    expect_read(base, 32'h4000_0800, "RING_BASE(6) after refused strobed writes");
    expect_read(size, 32'd5, "RING_SIZE(6) after refused strobed writes");
    expect_read(free, 32'h0000_8123, "RING_FREE(6) after refused strobed writes");

    // Legal driven data, part of it strobed
    expect_strobed_write(base, 32'h5A01_0000, 4'b1000, 1'b0, "RING_BASE(6) byte 3 alone");
    expect_read(base, 32'h5A00_0800, "RING_BASE(6) after a write of byte 3");
    expect_read(free, '0, "RING_FREE(6) after a RING_BASE write");
    expect_write(free, 32'h0000_8123, 1'b0, "RING_FREE(6)");
    expect_strobed_write(size, 32'h0000_0007, 4'b0001, 1'b0, "RING_SIZE(6) of 7, byte 0 alone");
    expect_read(size, 32'd7, "RING_SIZE(6) after a write of byte 0");
    expect_read(free, '0, "RING_FREE(6) after a RING_SIZE write");
    expect_strobed_write(size, 32'h0000_0002, 4'b0010, 1'b0, "RING_SIZE(6) of 2, byte 1 alone");
    expect_read(size, 32'd7, "RING_SIZE(6) after a write without byte 0");
    expect_write(base, '0, 1'b0, "RING_BASE(6) back to zero");
    expect_write(size, '0, 1'b0, "RING_SIZE(6) back to zero");
  endtask

  // Aligned addresses of every single register and of channels 0, 1, 2 and
  // 15 in every per-channel array
  function automatic void tested_registers(ref logic [11:0] addresses[$]);
    addresses.delete();
    for (int offset = 0; offset <= int'(LAST_SINGLE); offset += 4) addresses.push_back(12'(offset));
    foreach (TESTED_CHANNELS[n]) begin
      int ch = TESTED_CHANNELS[n];
      addresses.push_back(phase_address(ch));
      addresses.push_back(control_address(ch));
      for (int r = 0; r < RING_REGISTERS; r++) addresses.push_back(ring_address(RING_BASE_0 + 12'(4 * r), ch));
      for (int c = 0; c < COUNTERS; c++) addresses.push_back(CNT_BURSTS_0 + 12'(4 * c) + 12'(ch) * COUNTER_STRIDE);
    end
  endfunction

  // Data that the aligned register would take and that changes it
  function automatic logic [31:0] changing_data(logic [11:0] address, logic [31:0] current);
    if (address inside {IRQ_STATUS, HDR_ERR, CANCEL_STATUS}) return '1;
    if (address >= RING_BASE_0 && address < CNT_BURSTS_0) begin
      case (address[4:0])
        5'h00: return ~current & ~32'h7FF;
        5'h04: return (current + 32'd4) % 32'(MAX_LOG2_SLOTS + 1);
        5'h08: return 32'h8000 | (~current & 32'h7FFF);
        default: return ~current;
      endcase
    end
    return ~current;
  endfunction

  // Counts raised on the channels under test
  function automatic logic [31:0] expected_count(logic [11:0] address);
    int channel = int'((address - CNT_BURSTS_0) / COUNTER_STRIDE);
    logic [11:0] counter = (address - CNT_BURSTS_0) % COUNTER_STRIDE;
    if (counter == 12'h000) return 32'(channel % 3 + 1);
    if (counter == 12'h004 && channel == 15) return 32'd1;
    return '0;
  endfunction

  // Addresses 1 to 3 bytes past a register: PSLVERR, no write, no read side effect
  task automatic unaligned_accesses();
    logic [11:0] addresses[$];
    logic [31:0] original[$];
    logic [31:0] data;
    logic error;
    int refusals = 0;

    tested_registers(addresses);

    // Settings away from their reset values, counts on the counters
    status.dma_idle = 1'b1;
    foreach (addresses[n]) begin
      if (addresses[n] >= CNT_BURSTS_0) apb_read(addresses[n], data);
    end
    foreach (TESTED_CHANNELS[n]) begin
      int ch = TESTED_CHANNELS[n];
      phase_write(ch, 32'h2468_0000 | 32'(ch), 4'hF, 32'h2468_0000 | 32'(ch));
      expect_write(control_address(ch), 32'h0000_0051 | 32'(ch) << 4, 1'b0, $sformatf("CANCEL_CTRL(%0d)", ch));
      expect_write(ring_address(RING_BASE_0, ch), 32'h3000_0000 | 32'(ch) << 11, 1'b0, $sformatf("RING_BASE(%0d)", ch));
      expect_write(ring_address(RING_SIZE_0, ch), 32'(ch % 9), 1'b0, $sformatf("RING_SIZE(%0d)", ch));
      expect_write(ring_address(RING_FREE_0, ch), 32'h8000 | 32'(ch), 1'b0, $sformatf("RING_FREE(%0d)", ch));
      repeat (ch % 3 + 1) burst_start(chan_t'(ch));
    end
    sync_lock(chan_t'(15));
    overrun_pulse();
    saturation(chan_t'(7));
    idle(1);
    foreach (addresses[n]) begin
      data = '0;
      if (addresses[n] < CNT_BURSTS_0) apb_read(addresses[n], data);
      original.push_back(data);
    end

    foreach (addresses[n]) begin
      for (int offset = 1; offset < 4; offset++) begin
        setup_cycle(1'b0, addresses[n] + 12'(offset), '0, 4'h0);
        access_cycle(data, error);
        check(error, $sformatf("read of 0x%03h, %0d past a register, not refused", addresses[n] + 12'(offset),
                               offset));
        refusals++;
      end
    end

    // Writes run from the top of the map down, so that a misdirected DMA_CTRL
    // enable comes last and cannot refuse the misdirected ring writes.
    for (int n = addresses.size() - 1; n >= 0; n--) begin
      for (int offset = 1; offset < 4; offset++) begin
        expect_write(addresses[n] + 12'(offset), changing_data(addresses[n], original[n]), 1'b1,
                     $sformatf("write %0d past a register", offset));
        refusals++;
      end
    end

    foreach (addresses[n]) begin
      if (addresses[n] >= CNT_BURSTS_0) begin
        expect_read(addresses[n], expected_count(addresses[n]), "counter after unaligned accesses");
      end else begin
        expect_read(addresses[n], original[n], "register after unaligned accesses");
      end
    end
    $display("%0d unaligned accesses to %0d registers", refusals, addresses.size());
  endtask

  // A reset of one clock edge while canceller pairings, tuning words and the
  // steps are set must leave every register at its reset value, and no
  // checker may carry a value from before the reset into the next cycle
  task automatic one_cycle_reset();
    logic [31:0] first_read;
    expect_write(control_address(4), 32'h0000_0031, 1'b0, "CANCEL_CTRL(4) before a one-cycle reset");
    expect_write(control_address(6), 32'h0000_0051, 1'b0, "CANCEL_CTRL(6) before a one-cycle reset");
    expect_write(CANCEL_STEP, 32'h0000_0C03, 1'b0, "CANCEL_STEP before a one-cycle reset");
    phase_write(5, 32'h1234_5678, 4'hF, 32'h1234_5678);
    idle(2);
    reset_then_access(1'b0, control_address(4), '0, first_read, 1);
    check(first_read == '0, $sformatf("CANCEL_CTRL(4) read in the first cycle after a one-cycle reset: 0x%0h",
                                      first_read));
    idle(2);
    reset_values("after a one-cycle reset");
  endtask

  initial begin
    logic [31:0] first_read;

    repeat (4) @(negedge clk);
    reset_then_access(1'b0, CANCEL_STEP, '0, first_read);
    check(first_read == CANCEL_STEP_RESET, $sformatf(
          "CANCEL_STEP read in the first cycle after reset: 0x%0h, expected 0x%0h", first_read, CANCEL_STEP_RESET));
    idle(2);
    reset_values("after reset");

    interrupts();
    ring_registers();
    counters();
    cancel_steps();
    cancel_controls();
    cancel_status();
    retune_pulses_check();
    strobed_ring_writes();
    unaligned_accesses();
    retune_after_reset();
    reset_values("after the second reset");
    one_cycle_reset();

    idle(2);
    check(retune_pulses == phase_writes, $sformatf("%0d retune pulses for %0d PHASE_INC writes", retune_pulses,
                                                   phase_writes));
    if (errors == 0) begin
      $display("PASS: regs_unit, %0d checks in %0d cycles", checks, cycle);
    end else begin
      $fatal(1, "FAIL: regs_unit, %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
