// Common power-of-two scaling of a vector so that its wider component just
// fits OUT_W bits. Large vectors are shifted right (flooring), small ones left.
// Two stages: leading sign detection, then the shift.

module lrx_detector_scale #(
    parameter int IN_W  = 33,
    parameter int OUT_W = 18,
    parameter int TAG_W = 8
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_hold,
    input  logic                    i_valid,
    input  logic signed [ IN_W-1:0] i_x,
    input  logic signed [ IN_W-1:0] i_y,
    input  logic        [TAG_W-1:0] i_tag,
    output logic                    o_valid,
    output logic signed [OUT_W-1:0] o_x,
    output logic signed [OUT_W-1:0] o_y,
    output logic        [TAG_W-1:0] o_tag
);

  // Work at least OUT_W wide so narrow inputs are only ever shifted left
  localparam int WORK_W = (IN_W > OUT_W) ? IN_W : OUT_W;
  localparam int SHIFT_W = $clog2(WORK_W);

  logic signed [ WORK_W-1:0] x_wide;
  logic signed [ WORK_W-1:0] y_wide;
  logic        [ WORK_W-2:0] sign_change;
  logic        [SHIFT_W-1:0] shift_nxt;

  logic                      valid_r;
  logic signed [ WORK_W-1:0] x_r;
  logic signed [ WORK_W-1:0] y_r;
  logic        [SHIFT_W-1:0] shift_r;
  logic        [  TAG_W-1:0] tag_r;
  // Low bits fall off with the output truncation
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ WORK_W-1:0] x_shifted;
  logic signed [ WORK_W-1:0] y_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign x_wide = WORK_W'(i_x);
  assign y_wide = WORK_W'(i_y);

  // Leading sign detection on both components
  always_comb begin
    sign_change = '0;
    for (int bit_index = 0; bit_index < WORK_W - 1; bit_index++) begin
      sign_change[bit_index] = (x_wide[bit_index] ^ x_wide[bit_index+1]) |
                               (y_wide[bit_index] ^ y_wide[bit_index+1]);
    end
    shift_nxt = SHIFT_W'(WORK_W - 1);
    for (int bit_index = 0; bit_index < WORK_W - 1; bit_index++) begin
      if (sign_change[bit_index]) begin
        shift_nxt = SHIFT_W'(WORK_W - 2 - bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (!i_hold) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      x_r     <= x_wide;
      y_r     <= y_wide;
      shift_r <= shift_nxt;
      tag_r   <= i_tag;
    end
  end

  // Normalize to the full work width, keep the top OUT_W bits
  assign x_shifted = x_r <<< shift_r;
  assign y_shifted = y_r <<< shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (!i_hold) begin
      o_valid <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      o_x   <= x_shifted[WORK_W-1-:OUT_W];
      o_y   <= y_shifted[WORK_W-1-:OUT_W];
      o_tag <= tag_r;
    end
  end

`ifndef SYNTHESIS
  shift_in_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r |-> shift_r <= SHIFT_W'(WORK_W - 1))
  else $error("lrx_detector_scale: shift out of range");

  valid_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("lrx_detector_scale: o_valid unknown");
`endif

endmodule
