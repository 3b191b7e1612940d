// Synchronous show-ahead FIFO on a register array. o_data is the head entry
// whenever o_empty is low. Pushing when full or popping when empty is a usage
// error: the request is dropped and an assertion fires in simulation.

module lrx_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int REG_ARRAY_MAX_BITS = 4096;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // Larger FIFOs must be built on lrx_ram_1r1w, which is not done yet
  if (DEPTH * WIDTH > REG_ARRAY_MAX_BITS) begin : gen_size_error
    $error("lrx_fifo: %0d x %0d exceeds the register array limit", DEPTH, WIDTH);
  end

  if (DEPTH < 1) begin : gen_depth_error
    $error("lrx_fifo: DEPTH %0d is below 1", DEPTH);
  end

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push_accept;
  logic pop_accept;

  assign o_full = (count_r == FULL_COUNT);
  assign o_empty = (count_r == '0);
  assign o_count = count_r;
  assign o_data = mem[rd_ptr_r];

  // Drop illegal requests
  assign push_accept = i_push && !o_full;
  assign pop_accept = i_pop && !o_empty;

  // Pointer and count update
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push_accept) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop_accept) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end

    if (push_accept && !pop_accept) begin
      count_nxt = count_r + 1'b1;
    end else if (pop_accept && !push_accept) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Storage, not reset
  always_ff @(posedge i_clk) begin
    if (push_accept) begin
      mem[wr_ptr_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  // The bound checks are trivially true for some depths, which is fine
  /* verilator lint_off CMPCONST */
  push_when_full_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && o_full))
  else $error("lrx_fifo: push when full");

  pop_when_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && o_empty))
  else $error("lrx_fifo: pop when empty");

  count_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
  else $error("lrx_fifo: count %0d above depth", count_r);

  pointer_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_ptr_r <= LAST_PTR && rd_ptr_r <= LAST_PTR)
  else $error("lrx_fifo: pointer out of range");
  /* verilator lint_on CMPCONST */
`endif

endmodule
