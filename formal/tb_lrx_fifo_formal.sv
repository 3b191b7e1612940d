// Random driver for the FIFO ordering properties in simulation
module tb_lrx_fifo_formal;

  localparam int CYCLES = 20000;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       push;
  logic [3:0] data;
  logic       pop;

  lrx_fifo_formal u_props (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data),
      .i_pop  (pop)
  );

  always #1 clk = ~clk;

  initial begin
    push = 1'b0;
    pop  = 1'b0;
    data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      push = ($urandom % 3) != 0;
      pop  = ($urandom % 2) != 0;
      data = 4'($urandom);
      if (cycle % 997 == 500) rst_n = 1'b0;
      else rst_n = 1'b1;
    end
    $display("PASS");
    $finish;
  end

endmodule
