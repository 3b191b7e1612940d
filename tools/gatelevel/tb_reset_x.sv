// Gate-level reset check of lrx_top: every register starts unknown, the reset is
// held for RESET_CYCLES clock edges with the inputs idle, and the control outputs
// must be known (0 or 1) from the first edge in reset and for CHECK_CYCLES edges
// after it is released. Ends with PASS, or $error and $fatal on the first miss.
`timescale 1ns / 1ps

module tb_reset_x;

  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;
  localparam realtime HALF_PERIOD = 1.389ns;

  logic         i_clk = 1'b0;
  logic         i_rst_n;
  logic         i_adc_valid = 1'b0;
  logic [ 15:0] i_adc_i = '0;
  logic [ 15:0] i_adc_q = '0;
  logic [ 15:0] i_adc_b_i = '0;
  logic [ 15:0] i_adc_b_q = '0;
  logic [ 63:0] i_station_time = '0;
  logic         i_psel = 1'b0;
  logic         i_penable = 1'b0;
  logic         i_pwrite = 1'b0;
  logic [ 11:0] i_paddr = '0;
  logic [ 31:0] i_pwdata = '0;
  logic [  3:0] i_pstrb = '0;
  logic [  2:0] i_pprot = '0;
  logic [ 31:0] o_prdata;
  logic         o_pready;
  logic         o_pslverr;
  logic [  3:0] o_awid;
  logic [ 31:0] o_awaddr;
  logic [  7:0] o_awlen;
  logic [  2:0] o_awsize;
  logic [  1:0] o_awburst;
  logic         o_awlock;
  logic [  3:0] o_awcache;
  logic [  2:0] o_awprot;
  logic [  3:0] o_awqos;
  logic         o_awvalid;
  logic         i_awready = 1'b0;
  logic [127:0] o_wdata;
  logic [ 15:0] o_wstrb;
  logic         o_wlast;
  logic         o_wvalid;
  logic         i_wready = 1'b0;
  logic [  3:0] i_bid = '0;
  logic [  1:0] i_bresp = '0;
  logic         i_bvalid = 1'b0;
  logic         o_bready;
  logic         o_irq;

  lrx_top dut (.*);

  always #(HALF_PERIOD) i_clk = ~i_clk;

  int misses = 0;

  task automatic check_controls(input string when);
    logic [5:0] controls;
    controls = {o_pready, o_pslverr, o_awvalid, o_wvalid, o_bready, o_irq};
    if ($isunknown(controls)) begin
      misses++;
      $error("%s: unknown control output: pready %b pslverr %b awvalid %b wvalid %b bready %b irq %b",
             when, o_pready, o_pslverr, o_awvalid, o_wvalid, o_bready, o_irq);
    end
  endtask

  initial begin
    i_rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge i_clk);
      #(HALF_PERIOD / 2);
      check_controls($sformatf("reset cycle %0d", cycle));
    end
    i_rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge i_clk);
      #(HALF_PERIOD / 2);
      check_controls($sformatf("cycle %0d after reset", cycle));
    end
    if (misses != 0) $fatal(1, "FAIL: %0d checks saw an unknown control output", misses);
    $display("PASS: control outputs known in reset and for %0d cycles after it", CHECK_CYCLES);
    $finish;
  end

endmodule
