// Single-port RAM wrapper: register array up to 4,096 bits, ASAP7 macros above.
// The macro is picked by shape as the one that holds DEPTH with the fewest
// bits in total (fewest columns on a tie). Words narrower than the macro are
// zero-padded and extra columns are placed side by side for wide words.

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

  localparam int REG_ARRAY_MAX_BITS = 4096;

  // Shapes, index 0 is the register array
  localparam int SHAPE_NONE = -1;
  localparam int SHAPE_REGS = 0;
  localparam int SHAPE_2048X39 = 1;
  localparam int SHAPE_256X256 = 2;
  localparam int SHAPE_256X64 = 3;
  localparam int SHAPE_256X32 = 4;
  localparam int SHAPE_256X34 = 5;
  localparam int SHAPE_128X64 = 6;
  localparam int SHAPE_64X256 = 7;
  localparam int NUM_SHAPES = 8;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{0, 2048, 256, 256, 256, 256, 128, 64};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{0, 39, 256, 64, 32, 34, 64, 256};

  // Runs only at elaboration, so simulation coverage never sees it
  /* verilator coverage_off */
  function automatic int select_shape();
    int best = SHAPE_NONE;
    int best_bits = 0;
    int best_columns = 0;
    if (DEPTH * WIDTH <= REG_ARRAY_MAX_BITS) begin
      return SHAPE_REGS;
    end
    for (int shape = 1; shape < NUM_SHAPES; shape++) begin
      int columns;
      int bits;
      if (SHAPE_DEPTH[shape] >= DEPTH) begin
        columns = (WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape];
        bits = columns * SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape];
        if (best == SHAPE_NONE || bits < best_bits ||
            (bits == best_bits && columns < best_columns)) begin
          best = shape;
          best_bits = bits;
          best_columns = columns;
        end
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  localparam int SHAPE = select_shape();

  if (DEPTH < 2) begin : gen_depth_error
    $error("lrx_ram_sp: DEPTH %0d is below 2", DEPTH);
  end

  if (SHAPE == SHAPE_REGS) begin : gen_regs
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          o_rdata <= mem[i_addr];
        end
      end
    end

  end else if (SHAPE == SHAPE_NONE) begin : gen_shape_error
    $error("lrx_ram_sp: no macro holds %0d x %0d", DEPTH, WIDTH);

  end else begin : gen_macro
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int NUM_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = NUM_COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [    PADDED_W-1:0] macro_wdata;
    // Padding bits of the read word are left open on purpose
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Upper address and padding write bits tied to zero
    assign macro_addr  = MACRO_ADDR_W'(i_addr);
    assign macro_wdata = PADDED_W'(i_wdata);
    assign o_rdata     = macro_rdata[WIDTH-1:0];

    for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column
      case (SHAPE)
        SHAPE_2048X39: begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .addr_in(macro_addr),
              .ce_in  (i_en),
              .we_in  (i_we),
              .wd_in  (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        SHAPE_256X256: begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .addr_in(macro_addr),
              .ce_in  (i_en),
              .we_in  (i_we),
              .wd_in  (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        SHAPE_256X64: begin : gen_256x64
          fakeram_256x64 u_macro (
              .clk    (i_clk),
              .addr_in(macro_addr),
              .ce_in  (i_en),
              .we_in  (i_we),
              .wd_in  (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        SHAPE_256X32: begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .addr_in(macro_addr),
              .ce_in  (i_en),
              .we_in  (i_we),
              .wd_in  (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        SHAPE_256X34: begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .addr_in(macro_addr),
              .ce_in  (i_en),
              .we_in  (i_we),
              .wd_in  (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        SHAPE_128X64: begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .addr_in(macro_addr),
              .ce_in  (i_en),
              .we_in  (i_we),
              .wd_in  (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        SHAPE_64X256: begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .addr_in(macro_addr),
              .ce_in  (i_en),
              .we_in  (i_we),
              .wd_in  (macro_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (macro_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        default:
        begin : gen_no_macro
        end
      endcase
    end
  end

endmodule
