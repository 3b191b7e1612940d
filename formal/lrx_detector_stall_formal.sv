// The detector holds its symbol input only while its decision output waits,
// and never for more cycles in a row than the output has waited up to the
// cycle before.
module lrx_detector_stall_formal
  import lrx_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input chan_mask_t i_enable,
    input logic       i_valid,
    input symbol_t    i_symbol,
    input logic       i_ready
);

  // Runs are counted exactly up to HELD_MAX, where both counters stop
  localparam int HELD_MAX = 255;
  localparam int HELD_W = $clog2(HELD_MAX + 1);

  logic              ready;
  logic              valid;
  decision_t         decision;
  logic              input_waits;
  logic              output_waits;
  logic [HELD_W-1:0] input_held_r;
  logic [HELD_W-1:0] output_held_r;
  logic              within_output_stall;
  logic              past_valid_r;

  lrx_detector u_det (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_enable),
      .i_valid   (i_valid),
      .i_symbol  (i_symbol),
      .o_ready   (ready),
      .o_valid   (valid),
      .o_decision(decision),
      .i_ready   (i_ready)
  );

  // Cycles in a row that each side has waited, up to the cycle before
  assign input_waits  = i_valid && !ready;
  assign output_waits = valid && !i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_held_r  <= '0;
      output_held_r <= '0;
    end else begin
      if (!input_waits) begin
        input_held_r <= '0;
      end else if (input_held_r != HELD_W'(HELD_MAX)) begin
        input_held_r <= input_held_r + 1'b1;
      end
      if (!output_waits) begin
        output_held_r <= '0;
      end else if (output_held_r != HELD_W'(HELD_MAX)) begin
        output_held_r <= output_held_r + 1'b1;
      end
    end
  end

  assign within_output_stall = input_held_r < output_held_r
                               || output_held_r == HELD_W'(HELD_MAX);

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
      if (input_waits) assert (within_output_stall);
      // Strengthening for induction: the skid slot is used only behind a
      // held decision, and a held input follows a cycle of output stall
      assert (!u_det.skid_valid_r || u_det.out_valid_r);
      if (!ready) assert (output_held_r != '0);
    end
  end
`else
  input_within_output_stall_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_waits |-> within_output_stall)
  else $error("detector input held for %0d cycles after an output stall of %0d",
              input_held_r + 1'b1, output_held_r);

  ready_after_output_stall_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ready |-> output_held_r != '0)
  else $error("detector input held without an output stall in the cycle before");
`endif

endmodule
