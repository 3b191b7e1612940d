// Finds the two least reliable of the 14 newest symbols for the header retry.
// A tree of merges keeps the two smallest (reliability, position) pairs, one
// tree level per stage. Ties go to the lower position, the newer symbol.

module lrx_frame_sync_weakest #(
    parameter int SYMBOLS = 14,
    parameter int RELIABILITY_W = 8
) (
    input  logic                                  i_clk,
    input  logic                                  i_hold,
    input  logic [SYMBOLS-1:0][RELIABILITY_W-1:0] i_reliability,
    input  logic [SYMBOLS-1:0]                    i_up,
    output logic [        3:0]                    o_first,
    output logic                                  o_first_up,
    output logic [        3:0]                    o_second,
    output logic                                  o_second_up
);

  localparam int KEY_W = RELIABILITY_W + 1;
  localparam int POSITION_W = 4;
  localparam int LEVELS = $clog2(SYMBOLS);
  localparam int LEAVES = 2 ** LEVELS;
  localparam logic [KEY_W-1:0] NONE = '1;

  typedef struct packed {
    logic [KEY_W-1:0]      key;
    logic [POSITION_W-1:0] position;
    logic                  up;
  } pick_t;

  typedef struct packed {
    pick_t first;
    pick_t second;
  } node_t;

  node_t level_r[LEVELS+1][LEAVES];

  function automatic node_t merge(node_t left, node_t right);
    node_t result;
    if (left.first.key <= right.first.key) begin
      result.first  = left.first;
      result.second = (left.second.key <= right.first.key) ? left.second : right.first;
    end else begin
      result.first  = right.first;
      result.second = (left.first.key <= right.second.key) ? left.first : right.second;
    end
    return result;
  endfunction

  // Leaves, absent ones never win
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        level_r[0][leaf].second.key <= NONE;
        level_r[0][leaf].second.position <= '0;
        level_r[0][leaf].second.up <= 1'b0;
        if (leaf < SYMBOLS) begin
          level_r[0][leaf].first.key <= KEY_W'(i_reliability[leaf]);
          level_r[0][leaf].first.position <= POSITION_W'(leaf);
          level_r[0][leaf].first.up <= i_up[leaf];
        end else begin
          level_r[0][leaf].first.key <= NONE;
          level_r[0][leaf].first.position <= '0;
          level_r[0][leaf].first.up <= 1'b0;
        end
      end
    end
  end

  // Merge tree
  for (genvar level = 1; level <= LEVELS; level++) begin : gen_level
    always_ff @(posedge i_clk) begin
      if (!i_hold) begin
        for (int node = 0; node < (LEAVES >> level); node++) begin
          level_r[level][node] <= merge(level_r[level-1][2*node], level_r[level-1][2*node+1]);
        end
      end
    end
  end

  assign o_first     = level_r[LEVELS][0].first.position;
  assign o_first_up  = level_r[LEVELS][0].first.up;
  assign o_second    = level_r[LEVELS][0].second.position;
  assign o_second_up = level_r[LEVELS][0].second.up;


endmodule
