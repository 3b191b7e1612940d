// Moves a Gray-coded symbol back by a whole number of sectors and names the
// bit that crosses the nearer edge of the final sector
module lrx_frame_sync_remap (
    input  logic [2:0] i_bits,
    input  logic [2:0] i_sectors,
    input  logic       i_up,
    output logic [2:0] o_bits,
    output logic [2:0] o_weak
);

  import lrx_tables_pkg::GRAY_TO_SECTOR;
  import lrx_tables_pkg::SECTOR_TO_GRAY;

  logic [2:0] sector;
  logic [2:0] neighbour;

  assign sector = GRAY_TO_SECTOR[i_bits] - i_sectors;
  assign neighbour = i_up ? sector + 3'd1 : sector - 3'd1;
  assign o_bits = SECTOR_TO_GRAY[sector];
  assign o_weak = SECTOR_TO_GRAY[sector] ^ SECTOR_TO_GRAY[neighbour];

endmodule
