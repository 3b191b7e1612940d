// Ordering check of lrx_fifo against a reference queue: nothing lost,
// nothing duplicated, nothing reordered, flags exact.
module lrx_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic                   full;
  logic                   empty;
  logic [      WIDTH-1:0] head;
  logic [    COUNT_W-1:0] count;
  logic [      WIDTH-1:0] ref_queue_r[DEPTH];
  logic [    COUNT_W-1:0] ref_count_r;
  logic                   push_legal;
  logic                   pop_legal;
  logic                   past_valid_r;

  lrx_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push_legal),
      .i_data (i_data),
      .o_full (full),
      .i_pop  (pop_legal),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  // Requests are legal by construction, as every user must make them
  assign push_legal = i_push && !full;
  assign pop_legal  = i_pop && !empty;

  // Reference queue, head at index 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (pop_legal) begin
          ref_queue_r[k] <= (k + 1 < DEPTH) ? ref_queue_r[k+1] : ref_queue_r[k];
        end
      end
      if (push_legal) begin
        ref_queue_r[ref_count_r-COUNT_W'(pop_legal)] <= i_data;
      end
      ref_count_r <= ref_count_r + COUNT_W'(push_legal) - COUNT_W'(pop_legal);
    end
  end

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

`ifdef FORMAL
  initial past_valid_r = 1'b0;

  // Start in reset
  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      assert (count == ref_count_r);
      assert (empty == (ref_count_r == '0));
      assert (full == (ref_count_r == COUNT_W'(DEPTH)));
      if (!empty) assert (head == ref_queue_r[0]);
    end
  end

  // Strengthening for induction: every queued entry sits at its place in the array
  for (genvar k = 0; k < DEPTH; k++) begin : g_entry
    localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    logic [PTR_W:0] place;
    assign place = (u_fifo.rd_ptr_r + (PTR_W + 1)'(k)) % (PTR_W + 1)'(DEPTH);
    always_comb begin
      if (past_valid_r && i_rst_n && COUNT_W'(k) < ref_count_r) begin
        assert (u_fifo.mem[place[PTR_W-1:0]] == ref_queue_r[k]);
      end
      if (past_valid_r && i_rst_n) begin
        assert (u_fifo.rd_ptr_r < DEPTH && u_fifo.wr_ptr_r < DEPTH);
        assert ((u_fifo.wr_ptr_r + DEPTH - u_fifo.rd_ptr_r) % DEPTH == ref_count_r % DEPTH);
      end
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == ref_count_r)
  else $error("FIFO count differs from the reference");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (ref_count_r == '0))
  else $error("FIFO empty flag differs from the reference");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    full == (ref_count_r == COUNT_W'(DEPTH)))
  else $error("FIFO full flag differs from the reference");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !empty |-> head == ref_queue_r[0])
  else $error("FIFO head differs from the reference");
`endif

endmodule
