// Unit test of lrx_fifo at several depths

module tb_lrx_fifo;

  localparam int WATCHDOG_CYCLES = 300000;
  localparam int NUM_AGENTS = 3;

  logic clk = 0;
  always #5 clk = ~clk;

  logic [NUM_AGENTS-1:0] done;
  int errors[NUM_AGENTS];

  tb_fifo_agent #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_fifo_8 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  tb_fifo_agent #(
      .WIDTH(37),
      .DEPTH(5)
  ) u_fifo_5 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  tb_fifo_agent #(
      .WIDTH(4),
      .DEPTH(1)
  ) u_fifo_1 (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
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
