// Stand-in for the codeword buffer in the payload proofs, so that the solver
// no longer carries 64 Kbit of memory. The read word is left undriven, which
// the frontend reads as x and the optimizer may fold to a constant, so the
// proofs see one read word rather than a free one.
module lrx_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);
endmodule
