// Register block alone: write-one-to-clear, ring register refusal and counter clear
module tb_lrx_regs;
  import lrx_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;

  // Register map of the Interface specification
  localparam logic [11:0] DMA_CTRL = 12'h008;
  localparam logic [11:0] DMA_STATUS = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h030;
  localparam logic [11:0] IRQ_ENABLE = 12'h034;
  localparam logic [11:0] RING_BASE_0 = 12'h200;
  localparam logic [11:0] RING_SIZE_0 = 12'h204;
  localparam logic [11:0] RING_STRIDE = 12'h020;
  localparam logic [11:0] CNT_BURSTS_0 = 12'h400;
  localparam logic [11:0] CNT_LOCKS_0 = 12'h404;
  localparam logic [11:0] COUNTER_STRIDE = 12'h040;
  localparam logic [31:0] IRQ_RECORDS = 32'h1;
  localparam logic [31:0] IRQ_BUS_ERROR = 32'h4;
  localparam logic [31:0] IRQ_INPUT_OVERRUN = 32'h8;
  localparam int MAX_LOG2_SLOTS = 8;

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

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    interrupts();
    ring_registers();
    counters();

    idle(2);
    if (errors == 0) begin
      $display("PASS: regs_unit, %0d checks in %0d cycles", checks, cycle);
    end else begin
      $fatal(1, "FAIL: regs_unit, %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
