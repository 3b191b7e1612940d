// Random driver for the job queue properties in simulation
module tb_lrx_job_queue_formal;

  import lrx_pkg::*;

  localparam int CYCLES = 200000;
  localparam int MIN_WATCHED = 1000;
  localparam int MIN_PASSES = 100;

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          push;
  rs_job_t       job;
  logic    [1:0] pick;
  logic          ready;
  int            watched;
  int            passes;

  lrx_job_queue_formal u_props (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_job  (job),
      .i_pick (pick),
      .i_ready(ready)
  );

  always #1 clk = ~clk;

  // Watched jobs that left, and finals that passed an older mid-frame job
  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < 2; w++) begin
        if (u_props.watch_pop[w]) begin
          watched <= watched + 1;
          if (u_props.watch_final[w] && u_props.watch_queued_r[1-w]
              && !u_props.watch_final[1-w] && u_props.watch_older[1-w]) begin
            passes <= passes + 1;
          end
        end
      end
    end
  end

  initial begin
    watched = 0;
    passes = 0;
    push = 1'b0;
    pick = '0;
    ready = 1'b0;
    job = '0;
    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      push = ($urandom % 3) != 0;
      for (int index = 0; index < $bits(rs_job_t); index += 32) begin
        job[index+:32] = $urandom;
      end
      // Mostly a few channels, so their jobs meet in the queue
      if (($urandom % 4) != 0) job.channel = chan_t'($urandom % 3);
      job.final_codeword = ($urandom % 3) == 0;
      pick = 2'($urandom % 4 == 0 ? $urandom : 0);
      ready = ($urandom % 8) < (cycle % 5000 < 2500 ? 3 : 6);
      rst_n = (cycle % 49999) != 25000;
    end
    if (watched < MIN_WATCHED || passes < MIN_PASSES) begin
      $display("FAIL: %0d watched jobs left, %0d finals passed a mid-frame job", watched, passes);
      $fatal(1);
    end
    $display("watched jobs %0d, finals passing mid-frame jobs %0d", watched, passes);
    $display("PASS");
    $finish;
  end

endmodule
