// One inversionless Berlekamp-Massey step, shared by the errors-only and the
// errata locators: the discrepancy of iteration i_iteration and the updated
// locator gamma * Lambda + delta * x * B. Purely combinational; the caller
// registers the discrepancy in one cycle and the locator in the next.

module lrx_rs_bm_step
  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;
#(
    parameter int TERMS = LOCATOR_TERMS
) (
    input  logic [  RS_PARITY-1:0][GF_W-1:0] i_syndrome,
    input  logic [ITERATION_W-1:0]           i_iteration,
    input  logic [      TERMS-1:0][GF_W-1:0] i_locator,
    input  logic [      TERMS-1:0][GF_W-1:0] i_helper,
    input  gf_t                              i_gamma,
    input  gf_t                              i_delta,
    output gf_t                              o_delta,
    output logic [      TERMS-1:0][GF_W-1:0] o_locator
);

  localparam int WINDOW = 1 << ITERATION_W;

  // Discrepancy. The syndromes are zero-padded to the range of the
  // iteration counter so that no index can pass the end of the array.
  always_comb begin
    logic [WINDOW-1:0][GF_W-1:0] syndrome_window;
    syndrome_window = '0;
    syndrome_window[RS_PARITY-1:0] = i_syndrome;
    o_delta = '0;
    for (int j = 0; j < TERMS; j++) begin
      if (int'(i_iteration) >= j) begin
        o_delta = o_delta ^ gf_mul(i_locator[j], syndrome_window[i_iteration-ITERATION_W'(j)]);
      end
    end
  end

  // Locator update
  always_comb begin
    for (int j = 0; j < TERMS; j++) begin
      if (j == 0) begin
        o_locator[j] = gf_mul(i_gamma, i_locator[j]);
      end else begin
        o_locator[j] = gf_mul(i_gamma, i_locator[j]) ^ gf_mul(i_delta, i_helper[j-1]);
      end
    end
  end

endmodule
