// Random traffic on one lrx_ram_1r1w instance, checked against a scoreboard array

module tb_ram_1r1w_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int EXPECTED_SHAPE = 0,
    parameter int NUM_OPS = 20000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  lrx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // Scoreboard
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] unwritten_value[DEPTH];
  bit unwritten_seen[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word[chunk+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  bit pending_read;
  bit pending_known;
  logic [WIDTH-1:0] pending_data;
  logic [ADDR_W-1:0] pending_addr;
  logic [WIDTH-1:0] held_data;
  bit held_valid;
  int num_reads;
  int num_collisions;
  int num_unwritten_reads;
  int num_hold_checks;

  task automatic check_previous();
    if (pending_read) begin
      if (pending_known) begin
        if (rd_data !== pending_data) begin
          o_errors++;
          if (o_errors < 10) begin
            $display("ram_1r1w %0dx%0d: addr %0d read %h expected %h", DEPTH, WIDTH, pending_addr,
                     rd_data, pending_data);
          end
        end
      end else begin
        num_unwritten_reads++;
        if (unwritten_seen[pending_addr]) begin
          if (rd_data !== unwritten_value[pending_addr]) begin
            o_errors++;
            if (o_errors < 10)
              $display(
                  "ram_1r1w %0dx%0d: unwritten addr %0d read %h, earlier %h",
                  DEPTH,
                  WIDTH,
                  pending_addr,
                  rd_data,
                  unwritten_value[pending_addr]
              );
          end
        end else begin
          unwritten_value[pending_addr] = rd_data;
          unwritten_seen[pending_addr]  = 1;
        end
      end
      held_data  = rd_data;
      held_valid = 1;
    end else if (held_valid) begin
      num_hold_checks++;
      if (rd_data !== held_data) begin
        o_errors++;
        $display("ram_1r1w %0dx%0d: read data changed without a read", DEPTH, WIDTH);
      end
    end
  endtask

  // The read sees the scoreboard before this cycle's write
  task automatic issue(input bit op_rd, input int op_rd_addr, input bit op_wr,
                       input int op_wr_addr);
    rd_en = op_rd;
    rd_addr = ADDR_W'(op_rd_addr);
    wr_en = op_wr;
    wr_addr = ADDR_W'(op_wr_addr);
    wr_data = random_word();
    pending_read = op_rd;
    pending_addr = rd_addr;
    pending_known = written[op_rd_addr];
    pending_data = model[op_rd_addr];
    if (op_rd) begin
      num_reads++;
      if (op_wr && op_rd_addr == op_wr_addr) begin
        num_collisions++;
      end
    end
    if (op_wr) begin
      model[op_wr_addr]   = wr_data;
      written[op_wr_addr] = 1;
    end
  endtask

  initial begin
    o_done = 0;
    o_errors = 0;
    rd_en = 0;
    wr_en = 0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    num_reads = 0;
    num_collisions = 0;
    num_unwritten_reads = 0;
    num_hold_checks = 0;
    pending_read = 0;
    held_valid = 0;

    if (dut.SHAPE != EXPECTED_SHAPE) begin
      o_errors++;
      $display("ram_1r1w %0dx%0d: shape %0d, expected %0d", DEPTH, WIDTH, dut.SHAPE,
               EXPECTED_SHAPE);
    end

    // Unwritten entries read twice with idle cycles between
    for (int probe = 0; probe < 8; probe++) begin
      automatic int probe_addr = $urandom_range(0, DEPTH - 1);
      @(negedge i_clk);
      check_previous();
      issue(1, probe_addr, 0, 0);
      @(negedge i_clk);
      check_previous();
      issue(0, 0, 0, 0);
      @(negedge i_clk);
      check_previous();
      issue(1, probe_addr, 0, 0);
    end

    // Random traffic with forced same-address read and write
    for (int op = 0; op < NUM_OPS; op++) begin
      automatic int op_rd_addr = $urandom_range(0, DEPTH - 1);
      automatic
      int
      op_wr_addr = ($urandom_range(
          0, 3
      ) == 0) ? op_rd_addr : $urandom_range(
          0, DEPTH - 1
      );
      automatic bit op_rd = $urandom_range(0, 99) < 70;
      automatic bit op_wr = $urandom_range(0, 99) < 50;
      @(negedge i_clk);
      check_previous();
      issue(op_rd, op_rd_addr, op_wr, op_wr_addr);
    end
    @(negedge i_clk);
    check_previous();
    issue(0, 0, 0, 0);
    @(negedge i_clk);
    check_previous();

    if (num_unwritten_reads == 0 || num_hold_checks == 0 || num_collisions == 0) begin
      o_errors++;
      $display("ram_1r1w %0dx%0d: coverage hole", DEPTH, WIDTH);
    end
    $display(
        "ram_1r1w %0dx%0d shape %0d: %0d reads, %0d same-address, %0d of unwritten entries, %0d hold checks, %0d errors",
        DEPTH, WIDTH, dut.SHAPE, num_reads, num_collisions, num_unwritten_reads, num_hold_checks,
        o_errors);
    o_done = 1;
  end

endmodule
