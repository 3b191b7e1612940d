// Shared Reed-Solomon decoder for t = 3. Berlekamp-Massey runs on one job
// while the Chien search and Forney's formula run on the previous one, and
// results leave in job order.

module lrx_rs_decoder
  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_job_valid,
    input  rs_job_t    i_job,
    output logic       o_job_ready,
    output logic       o_result_valid,
    output rs_result_t o_result,
    input  logic       i_result_ready
);

  logic        locator_valid;
  logic        locator_ready;
  rs_locator_t locator;

  lrx_rs_bm u_bm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_job_valid(i_job_valid),
      .i_job      (i_job),
      .o_job_ready(o_job_ready),
      .o_valid    (locator_valid),
      .o_locator  (locator),
      .i_ready    (locator_ready)
  );

  lrx_rs_chien u_chien (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (locator_valid),
      .i_locator     (locator),
      .o_ready       (locator_ready),
      .o_result_valid(o_result_valid),
      .o_result      (o_result),
      .i_result_ready(i_result_ready)
  );

`ifndef SYNTHESIS
  // Jobs inside the decoder: one per stage plus the output register
  localparam int IN_FLIGHT_MAX = 3;
  int in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 0;
    end else begin
      in_flight_r <= in_flight_r + int'(i_job_valid && o_job_ready)
          - int'(o_result_valid && i_result_ready);
    end
  end

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));

  a_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r >= 0 && in_flight_r <= IN_FLIGHT_MAX);

  a_no_result_without_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> in_flight_r > 0);
`endif

endmodule
