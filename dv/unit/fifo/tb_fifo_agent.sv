// Directed and random traffic on one lrx_fifo instance against a queue model

module tb_fifo_agent #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 8,
    parameter int NUM_RANDOM_CYCLES = 40000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] data_in;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] data_out;
  logic               empty;
  logic [COUNT_W-1:0] count;

  lrx_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (data_in),
      .o_full (full),
      .i_pop  (pop),
      .o_data (data_out),
      .o_empty(empty),
      .o_count(count)
  );

  logic [WIDTH-1:0] model[$];
  int num_checks;
  int num_full_cycles;
  int num_empty_cycles;
  int num_both;
  int num_resets;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word[chunk+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // Compare outputs with the model after each clock edge
  task automatic check_outputs(input string phase);
    num_checks++;
    if (count !== COUNT_W'(model.size()) || full !== (model.size() == DEPTH) ||
        empty !== (model.size() == 0) || (model.size() != 0 && data_out !== model[0])) begin
      o_errors++;
      if (o_errors < 10) begin
        $display("fifo %0dx%0d %s: count %0d full %0b empty %0b head %h, model size %0d head %h",
                 DEPTH, WIDTH, phase, count, full, empty, data_out, model.size(),
                 (model.size() != 0) ? model[0] : '0);
      end
    end
    if (full) num_full_cycles++;
    if (empty) num_empty_cycles++;
  endtask

  // One clock cycle with the given request, model updated in step
  task automatic cycle(input bit do_push, input bit do_pop, input bit do_reset, input string phase);
    rst_n = !do_reset;
    push = do_push;
    pop = do_pop;
    data_in = random_word();
    @(posedge i_clk);
    if (do_reset) begin
      model.delete();
      num_resets++;
    end else begin
      if (do_pop) void'(model.pop_front());
      if (do_push) model.push_back(data_in);
      if (do_push && do_pop) num_both++;
    end
    @(negedge i_clk);
    check_outputs(phase);
  endtask

  initial begin
    o_done = 0;
    o_errors = 0;
    num_checks = 0;
    num_full_cycles = 0;
    num_empty_cycles = 0;
    num_both = 0;
    num_resets = 0;
    rst_n = 0;
    push = 0;
    pop = 0;
    data_in = '0;
    @(negedge i_clk);

    // Reset, then empty
    repeat (3) cycle(0, 0, 1, "reset");
    cycle(0, 0, 0, "empty");

    // Fill to full, then drain
    for (int item = 0; item < DEPTH; item++) cycle(1, 0, 0, "fill");
    if (!full) begin
      o_errors++;
      $display("fifo %0dx%0d: not full after %0d pushes", DEPTH, WIDTH, DEPTH);
    end
    cycle(0, 0, 0, "full idle");
    for (int item = 0; item < DEPTH; item++) cycle(0, 1, 0, "drain");
    if (!empty) begin
      o_errors++;
      $display("fifo %0dx%0d: not empty after draining", DEPTH, WIDTH);
    end

    // Simultaneous push and pop at every fill level below full
    for (int level = 1; level < DEPTH; level++) begin
      while (model.size() < level) cycle(1, 0, 0, "level");
      repeat (DEPTH + 2) cycle(1, 1, 0, "push and pop");
    end
    while (model.size() > 0) cycle(0, 1, 0, "drain");

    // Random traffic in bursts leaning to full or to empty, with resets
    for (int step = 0; step < NUM_RANDOM_CYCLES; step++) begin
      automatic int lean = (step / 500) % 3;
      automatic int push_percent = (lean == 0) ? 70 : (lean == 1) ? 30 : 50;
      automatic bit want_push = $urandom_range(0, 99) < push_percent;
      automatic bit want_pop = $urandom_range(0, 99) < (100 - push_percent);
      automatic bit do_reset = $urandom_range(0, 999) == 0;
      if (do_reset) begin
        // Requests during reset must be ignored
        cycle(want_push, want_pop, 1, "mid-traffic reset");
      end else begin
        cycle(want_push && model.size() < DEPTH, want_pop && model.size() > 0, 0, "random");
      end
    end
    while (model.size() > 0) cycle(0, 1, 0, "final drain");
    push = 0;
    pop  = 0;

    if (num_full_cycles == 0 || num_empty_cycles == 0 || (DEPTH > 1 && num_both == 0) || num_resets < 5) begin
      o_errors++;
      $display("fifo %0dx%0d: coverage hole (full %0d empty %0d both %0d resets %0d)", DEPTH,
               WIDTH, num_full_cycles, num_empty_cycles, num_both, num_resets);
    end
    $display(
        "fifo %0dx%0d: %0d checks, %0d full cycles, %0d empty cycles, %0d push+pop, %0d resets, %0d errors",
        DEPTH, WIDTH, num_checks, num_full_cycles, num_empty_cycles, num_both, num_resets,
        o_errors);
    o_done = 1;
  end

endmodule
