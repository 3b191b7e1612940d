// One-read one-write RAM wrapper: register array up to 4,096 bits, ASAP7
// register-file macros above. The macro is picked by shape as in lrx_ram_sp.
// An array deeper than every macro is split into banks by its upper address
// bits, with the shape that needs the fewest macros (fewest bits on a tie).
// A read of the address being written in the same cycle returns the old word.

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

  localparam int REG_ARRAY_MAX_BITS = 4096;

  // Shapes, index 0 is the register array
  localparam int SHAPE_NONE = -1;
  localparam int SHAPE_REGS = 0;
  localparam int SHAPE_32X46 = 1;
  localparam int SHAPE_64X64 = 2;
  localparam int SHAPE_128X64 = 3;
  localparam int NUM_SHAPES = 4;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{0, 32, 64, 128};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{0, 46, 64, 64};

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

  function automatic int select_banked_shape();
    int best = SHAPE_NONE;
    int best_macros = 0;
    int best_bits = 0;
    for (int shape = 1; shape < NUM_SHAPES; shape++) begin
      int macros;
      int bits;
      macros = ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape]) *
          ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
      bits = macros * SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape];
      if (best == SHAPE_NONE || macros < best_macros ||
          (macros == best_macros && bits < best_bits)) begin
        best = shape;
        best_macros = macros;
        best_bits = bits;
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  localparam int SINGLE_SHAPE = select_shape();
  localparam int SHAPE = (SINGLE_SHAPE == SHAPE_NONE) ? select_banked_shape() : SINGLE_SHAPE;

  if (DEPTH < 2) begin : gen_depth_error
    $error("lrx_ram_1r1w: DEPTH %0d is below 2", DEPTH);
  end

  if (SHAPE == SHAPE_REGS) begin : gen_regs
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem[i_rd_addr];
      end
    end

  end else if (SHAPE == SHAPE_NONE) begin : gen_shape_error
    $error("lrx_ram_1r1w: no macro holds %0d x %0d", DEPTH, WIDTH);

  end else if (DEPTH <= SHAPE_DEPTH[SHAPE]) begin : gen_macro
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int NUM_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = NUM_COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [    PADDED_W-1:0] macro_wr_data;
    logic [ MACRO_WIDTH-1:0] macro_mask;
    // Padding bits of the read word are left open on purpose
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] macro_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // Upper address and padding write bits tied to zero, mask fully on
    assign macro_wr_addr = MACRO_ADDR_W'(i_wr_addr);
    assign macro_rd_addr = MACRO_ADDR_W'(i_rd_addr);
    assign macro_wr_data = PADDED_W'(i_wr_data);
    assign macro_mask    = '1;
    assign o_rd_data     = macro_rd_data[WIDTH-1:0];

    for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column
      case (SHAPE)
        SHAPE_32X46: begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (i_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_mask)
          );
        end
        SHAPE_64X64: begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (i_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_mask)
          );
        end
        SHAPE_128X64: begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_rd_en),
              .raddr_in (macro_rd_addr),
              .rdata_out(macro_rd_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (i_wr_en),
              .waddr_in (macro_wr_addr),
              .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_mask)
          );
        end
        default:
        begin : gen_no_macro
        end
      endcase
    end

  end else begin : gen_banked
    localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int NUM_BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int BANK_W = $clog2(NUM_BANKS);
    localparam int NUM_COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_W = NUM_COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [    PADDED_W-1:0] macro_wr_data;
    logic [ MACRO_WIDTH-1:0] macro_mask;
    logic [      BANK_W-1:0] wr_bank;
    logic [      BANK_W-1:0] rd_bank;
    logic [      BANK_W-1:0] rd_bank_r;
    logic [   NUM_BANKS-1:0] bank_wr_en;
    logic [   NUM_BANKS-1:0] bank_rd_en;
    // Padding bits of the read word are left open on purpose
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0] macro_rd_data [NUM_BANKS];
    /* verilator lint_on UNUSEDSIGNAL */

    // Low address bits pick the row, high bits the bank
    assign macro_wr_addr = i_wr_addr[MACRO_ADDR_W-1:0];
    assign macro_rd_addr = i_rd_addr[MACRO_ADDR_W-1:0];
    assign wr_bank = BANK_W'(i_wr_addr >> MACRO_ADDR_W);
    assign rd_bank = BANK_W'(i_rd_addr >> MACRO_ADDR_W);
    assign macro_wr_data = PADDED_W'(i_wr_data);
    assign macro_mask = '1;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_enable
      assign bank_wr_en[bank] = i_wr_en && wr_bank == BANK_W'(bank);
      assign bank_rd_en[bank] = i_rd_en && rd_bank == BANK_W'(bank);
    end

    // Every macro holds its last read word, so the bank of the last read picks it.
    // The mux is padded to a power of two so that no select passes its end.
    logic [PADDED_W-1:0] bank_word[2**BANK_W];

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_bank_r <= rd_bank;
      end
    end

    for (genvar bank = 0; bank < 2 ** BANK_W; bank++) begin : gen_bank_word
      if (bank < NUM_BANKS) begin : gen_present
        assign bank_word[bank] = macro_rd_data[bank];
      end else begin : gen_absent
        assign bank_word[bank] = '0;
      end
    end

    assign o_rd_data = bank_word[rd_bank_r][WIDTH-1:0];

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
      for (genvar column = 0; column < NUM_COLUMNS; column++) begin : gen_column
        case (SHAPE)
          SHAPE_32X46: begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (bank_rd_en[bank]),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (bank_wr_en[bank]),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (macro_mask)
            );
          end
          SHAPE_64X64: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (bank_rd_en[bank]),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (bank_wr_en[bank]),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (macro_mask)
            );
          end
          SHAPE_128X64: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (bank_rd_en[bank]),
                .raddr_in (macro_rd_addr),
                .rdata_out(macro_rd_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wen_in   (bank_wr_en[bank]),
                .waddr_in (macro_wr_addr),
                .wdata_in (macro_wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in (macro_mask)
            );
          end
          default:
          begin : gen_no_macro
          end
        endcase
      end
    end
  end

endmodule
