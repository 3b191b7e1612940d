// Unit test of lrx_ram_sp and lrx_ram_1r1w at register and macro shapes

module tb_lrx_ram;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int NUM_AGENTS = 6;

  logic clk = 0;
  always #5 clk = ~clk;

  logic [NUM_AGENTS-1:0] done;
  int errors[NUM_AGENTS];

  // Register array, 2048x39 and 256x256 macros
  tb_ram_sp_agent #(
      .DEPTH(64),
      .WIDTH(32),
      .EXPECTED_SHAPE(0)
  ) u_sp_regs (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_ram_sp_agent #(
      .DEPTH(2048),
      .WIDTH(39),
      .EXPECTED_SHAPE(1)
  ) u_sp_2048x39 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_ram_sp_agent #(
      .DEPTH(256),
      .WIDTH(256),
      .EXPECTED_SHAPE(2)
  ) u_sp_256x256 (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  // Register array and two 64x64 register files side by side
  tb_ram_1r1w_agent #(
      .DEPTH(32),
      .WIDTH(24),
      .EXPECTED_SHAPE(0)
  ) u_1r1w_regs (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  tb_ram_1r1w_agent #(
      .DEPTH(64),
      .WIDTH(128),
      .EXPECTED_SHAPE(2)
  ) u_1r1w_64x128 (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  // Six banks of two 128x64 register files side by side
  tb_ram_1r1w_agent #(
      .DEPTH(768),
      .WIDTH(128),
      .EXPECTED_SHAPE(3)
  ) u_1r1w_banked (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (!(&done) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    @(posedge clk);
    total = 0;
    foreach (errors[agent]) total += errors[agent];
    if (!(&done)) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1);
    end else if (total != 0) begin
      $display("FAIL: %0d mismatches", total);
      $fatal(1);
    end else begin
      $display("PASS");
      $finish;
    end
  end

endmodule
