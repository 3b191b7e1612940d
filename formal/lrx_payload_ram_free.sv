// Codeword buffer stand-in for the payload proofs. It keeps no contents and
// its read word is free in every cycle, so the proofs hold for any word the
// buffer returns.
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

  // The frontend keeps the attribute but drives the wire with x, which the
  // optimizer can fold to a constant. Every script that reads this file
  // therefore runs cutpoint a:anyseq straight after reading the design.
  (* anyseq *) logic [WIDTH-1:0] free_word;

  assign o_rdata = free_word;

endmodule
