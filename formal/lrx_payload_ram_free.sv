// Stand-in for the codeword buffer in the payload proofs. The read word is
// left undriven, so the proof takes it as a free input in every cycle. The
// record order does not depend on the bytes, and the solver no longer
// carries 64 Kbit of memory.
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
