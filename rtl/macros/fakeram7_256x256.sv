// Simulation model of the fakeram7_256x256 single-port macro (never synthesized)

module fakeram7_256x256 (
    input  logic         clk,
    input  logic [  7:0] addr_in,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 256;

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

  // Read data is held until the next read
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
