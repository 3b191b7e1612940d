// Moves a Gray-coded symbol back by a whole number of sectors
module lrx_frame_sync_remap (
    input  logic [2:0] i_bits,
    input  logic [2:0] i_sectors,
    output logic [2:0] o_bits
);

  import lrx_tables_pkg::GRAY_TO_SECTOR;
  import lrx_tables_pkg::SECTOR_TO_GRAY;

  logic [2:0] sector;

  assign sector = GRAY_TO_SECTOR[i_bits] - i_sectors;
  assign o_bits = SECTOR_TO_GRAY[sector];

endmodule
