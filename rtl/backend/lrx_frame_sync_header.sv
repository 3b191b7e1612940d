// Header check of one candidate: the 14 newest symbols of the channel,
// corrected by the candidate's sector error, read as the 40 header bits.
// Passes on a matching CRC-16 and a length of 1 to 2,000. Purely
// combinational.

module lrx_frame_sync_header
  import lrx_pkg::*;
#(
    parameter int SYMBOLS = 14
) (
    input  logic [    SYMBOLS-1:0][2:0] i_symbols,
    input  logic [            2:0]      i_sectors,
    output logic                        o_pass,
    output logic [HEADER_BITS-1:0]      o_header,
    output logic [   LENGTH_W-1:0]      o_length,
    output logic [     TYPE_W-1:0]      o_frame_type,
    output logic [      SEQ_W-1:0]      o_frame_sequence,
    output logic [            1:0]      o_first_bits
);

  localparam int PROTECTED_BITS = LENGTH_W + TYPE_W + SEQ_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_PRESET = 16'hFFFF;

  logic [SYMBOLS-1:0][2:0] corrected;
  logic [3*SYMBOLS-1:0] stream;
  logic [HEADER_BITS-1:0] header;
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] received_crc;
  logic length_ok;
  // The last two stream bits are payload, taken separately
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3*SYMBOLS-HEADER_BITS-1:0] stream_tail;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sector correction, index 0 is the newest symbol
  for (genvar index = 0; index < SYMBOLS; index++) begin : gen_symbol
    lrx_frame_sync_remap u_remap (
        .i_bits   (i_symbols[index]),
        .i_sectors(i_sectors),
        .o_bits   (corrected[index])
    );
    assign stream[3*index+:3] = corrected[index];
  end

  // Header bit 0 is the most significant bit of the stream
  assign header = stream[3*SYMBOLS-1-:HEADER_BITS];
  assign o_header = header;
  assign stream_tail = stream[3*SYMBOLS-HEADER_BITS-1:0];
  assign o_first_bits = corrected[0][1:0];

  assign o_length = header[HEADER_BITS-1-:LENGTH_W];
  assign o_frame_type = header[HEADER_BITS-LENGTH_W-1-:TYPE_W];
  assign o_frame_sequence = header[HEADER_BITS-LENGTH_W-TYPE_W-1-:SEQ_W];
  assign received_crc = header[CRC_W-1:0];

  // CRC-16, MSB first
  always_comb begin
    crc = CRC_PRESET;
    for (int index = PROTECTED_BITS - 1; index >= 0; index--) begin
      if (crc[CRC_W-1] ^ header[CRC_W+index]) begin
        crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      end else begin
        crc = {crc[CRC_W-2:0], 1'b0};
      end
    end
  end

  assign length_ok = o_length >= LENGTH_W'(MIN_FRAME_BYTES) &&
      o_length <= LENGTH_W'(MAX_FRAME_BYTES);
  assign o_pass = length_ok && crc == received_crc;

endmodule
