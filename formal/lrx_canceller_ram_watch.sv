// RAM stand-in for the canceller proof. It keeps the word of one address,
// chosen freely at the start and held, and returns a free word for every
// other read, so a property of the watched word holds for every address.
module lrx_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  // Scripts that read this file run cutpoint a:anyseq after reading it,
  // because the frontend drives these wires with x
  (* anyseq *) logic [WIDTH-1:0] free_word;

  // The watched address is taken from a free wire in the first cycle and held.
  // A register that only loads itself is folded to x by the optimizer, and
  // the proof turns x into a value that is free in every cycle.
  (* anyseq *) logic [$clog2(DEPTH)-1:0] free_address;
  logic chosen_r;
  logic [$clog2(DEPTH)-1:0] chosen_address_r;
  logic [$clog2(DEPTH)-1:0] watch_address;
  logic [WIDTH-1:0] watch_word_r;

  initial chosen_r = 1'b0;

  assign watch_address = chosen_r ? chosen_address_r : free_address;

  always_ff @(posedge i_clk) begin
    chosen_r <= 1'b1;
    chosen_address_r <= watch_address;
    if (i_wr_en && i_wr_addr == watch_address) begin
      watch_word_r <= i_wr_data;
    end
    if (i_rd_en) begin
      o_rd_data <= i_rd_addr == watch_address ? watch_word_r : free_word;
    end
  end

endmodule
