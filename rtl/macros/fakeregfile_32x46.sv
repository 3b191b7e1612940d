// Simulation model of the fakeregfile_32x46 1R1W macro (never synthesized)

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  localparam int DEPTH = 32;
  localparam int WIDTH = 46;

  logic [WIDTH-1:0] mem[DEPTH];

  // Random power-up contents in two-state simulation, X elsewhere
`ifdef VERILATOR
  initial begin
    for (int row = 0; row < DEPTH; row++) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        mem[row][bit_index] = 1'($urandom);
      end
    end
  end
`endif

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the address being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
