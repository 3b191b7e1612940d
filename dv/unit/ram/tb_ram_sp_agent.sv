// Random traffic on one lrx_ram_sp instance, checked against a scoreboard array

module tb_ram_sp_agent #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  lrx_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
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

  // Pending check of the previous cycle
  bit pending_read;
  bit pending_known;
  logic [WIDTH-1:0] pending_data;
  logic [ADDR_W-1:0] pending_addr;
  logic [WIDTH-1:0] held_data;
  bit held_valid;
  int num_reads;
  int num_unwritten_reads;
  int num_hold_checks;

  task automatic check_previous();
    if (pending_read) begin
      if (pending_known) begin
        if (rdata !== pending_data) begin
          o_errors++;
          if (o_errors < 10) begin
            $display("ram_sp %0dx%0d: addr %0d read %h expected %h", DEPTH, WIDTH, pending_addr,
                     rdata, pending_data);
          end
        end
      end else begin
        num_unwritten_reads++;
        if (unwritten_seen[pending_addr]) begin
          if (rdata !== unwritten_value[pending_addr]) begin
            o_errors++;
            if (o_errors < 10)
              $display(
                  "ram_sp %0dx%0d: unwritten addr %0d read %h, earlier %h",
                  DEPTH,
                  WIDTH,
                  pending_addr,
                  rdata,
                  unwritten_value[pending_addr]
              );
          end
        end else begin
          unwritten_value[pending_addr] = rdata;
          unwritten_seen[pending_addr]  = 1;
        end
      end
      held_data  = rdata;
      held_valid = 1;
    end else if (held_valid) begin
      num_hold_checks++;
      if (rdata !== held_data) begin
        o_errors++;
        $display("ram_sp %0dx%0d: read data changed without a read", DEPTH, WIDTH);
      end
    end
  endtask

  task automatic issue(input bit op_en, input bit op_we, input int op_addr);
    en = op_en;
    we = op_we;
    addr = ADDR_W'(op_addr);
    wdata = random_word();
    pending_read = op_en && !op_we;
    pending_addr = addr;
    pending_known = written[op_addr];
    pending_data = model[op_addr];
    if (pending_read) begin
      num_reads++;
    end
    if (op_en && op_we) begin
      model[op_addr]   = wdata;
      written[op_addr] = 1;
    end
  endtask

  initial begin
    o_done = 0;
    o_errors = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    num_reads = 0;
    num_unwritten_reads = 0;
    num_hold_checks = 0;
    pending_read = 0;
    held_valid = 0;

    if (dut.SHAPE != EXPECTED_SHAPE) begin
      o_errors++;
      $display("ram_sp %0dx%0d: shape %0d, expected %0d", DEPTH, WIDTH, dut.SHAPE, EXPECTED_SHAPE);
    end

    // Unwritten entries read twice with idle cycles between
    for (int probe = 0; probe < 8; probe++) begin
      automatic int probe_addr = $urandom_range(0, DEPTH - 1);
      @(negedge i_clk);
      check_previous();
      issue(1, 0, probe_addr);
      @(negedge i_clk);
      check_previous();
      issue(0, 0, 0);
      @(negedge i_clk);
      check_previous();
      issue(1, 0, probe_addr);
    end

    // Random traffic, half of it on a small address window
    for (int op = 0; op < NUM_OPS; op++) begin
      automatic int choice = $urandom_range(0, 99);
      automatic
      int
      op_addr = (op % 2000 < 1000) ? $urandom_range(
          0, DEPTH - 1
      ) : $urandom_range(
          0, (DEPTH > 8 ? 7 : DEPTH - 1)
      );
      @(negedge i_clk);
      check_previous();
      if (choice < 40) begin
        issue(1, 1, op_addr);
      end else if (choice < 80) begin
        issue(1, 0, op_addr);
      end else begin
        issue(0, $urandom_range(0, 1) == 1, op_addr);
      end
    end
    @(negedge i_clk);
    check_previous();
    issue(0, 0, 0);
    @(negedge i_clk);
    check_previous();

    if (num_unwritten_reads == 0 || num_hold_checks == 0) begin
      o_errors++;
      $display("ram_sp %0dx%0d: coverage hole", DEPTH, WIDTH);
    end
    $display(
        "ram_sp %0dx%0d shape %0d: %0d reads, %0d of unwritten entries, %0d hold checks, %0d errors",
        DEPTH, WIDTH, dut.SHAPE, num_reads, num_unwritten_reads, num_hold_checks, o_errors);
    o_done = 1;
  end

endmodule
