// Finds the PICKS least reliable of the newest symbols for the header retry.
// A tree of merges keeps the PICKS smallest (reliability, position) pairs in
// order, one tree level per stage. Each merge places every entry by its rank
// among both lists, so it is one row of comparators and a one-hot select. On
// a tie the left list wins, which holds the lower positions, so ties go to
// the newer symbol.

module lrx_frame_sync_weakest #(
    parameter int SYMBOLS = 14,
    parameter int PICKS = 4,
    parameter int RELIABILITY_W = 8
) (
    input  logic                                  i_clk,
    input  logic                                  i_hold,
    input  logic [SYMBOLS-1:0][RELIABILITY_W-1:0] i_reliability,
    input  logic [SYMBOLS-1:0]                    i_up,
    output logic [  PICKS-1:0][              3:0] o_position,
    output logic [  PICKS-1:0]                    o_up
);

  localparam int KEY_W = RELIABILITY_W + 1;
  localparam int POSITION_W = 4;
  localparam int RANK_W = $clog2(2 * PICKS);
  localparam int LEVELS = $clog2(SYMBOLS);
  localparam int LEAVES = 2 ** LEVELS;
  localparam logic [KEY_W-1:0] NONE = '1;

  typedef struct packed {
    logic [KEY_W-1:0]      key;
    logic [POSITION_W-1:0] position;
    logic                  up;
  } pick_t;

  typedef pick_t [PICKS-1:0] node_t;

  node_t level_r[LEVELS+1][LEAVES];

  // Entry i of the left list has rank i plus the right entries strictly
  // below it, entry j of the right list j plus the left entries at or below
  function automatic node_t merge(node_t left, node_t right);
    node_t result;
    logic [PICKS-1:0][PICKS-1:0] left_wins;
    logic [RANK_W-1:0] left_rank[PICKS];
    logic [RANK_W-1:0] right_rank[PICKS];
    for (int i = 0; i < PICKS; i++) begin
      for (int j = 0; j < PICKS; j++) begin
        left_wins[i][j] = left[i].key <= right[j].key;
      end
    end
    for (int i = 0; i < PICKS; i++) begin
      left_rank[i]  = RANK_W'(i);
      right_rank[i] = RANK_W'(i);
      for (int j = 0; j < PICKS; j++) begin
        left_rank[i]  = left_rank[i] + RANK_W'(!left_wins[i][j]);
        right_rank[i] = right_rank[i] + RANK_W'(left_wins[j][i]);
      end
    end
    result = '0;
    for (int rank = 0; rank < PICKS; rank++) begin
      for (int i = 0; i < PICKS; i++) begin
        if (left_rank[i] == RANK_W'(rank)) begin
          result[rank] = result[rank] | left[i];
        end
        if (right_rank[i] == RANK_W'(rank)) begin
          result[rank] = result[rank] | right[i];
        end
      end
    end
    return result;
  endfunction

  // Leaves, absent symbols never win
  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      for (int leaf = 0; leaf < LEAVES; leaf++) begin
        for (int pick = 1; pick < PICKS; pick++) begin
          level_r[0][leaf][pick] <= '{key: NONE, position: '0, up: 1'b0};
        end
        if (leaf < SYMBOLS) begin
          level_r[0][leaf][0] <= '{
              key: KEY_W'(i_reliability[leaf]),
              position: POSITION_W'(leaf),
              up: i_up[leaf]
          };
        end else begin
          level_r[0][leaf][0] <= '{key: NONE, position: '0, up: 1'b0};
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

  for (genvar pick = 0; pick < PICKS; pick++) begin : gen_pick
    assign o_position[pick] = level_r[LEVELS][0][pick].position;
    assign o_up[pick]       = level_r[LEVELS][0][pick].up;
  end

  if (PICKS > SYMBOLS || SYMBOLS > 2 ** POSITION_W) begin : gen_size_error
    $error("lrx_frame_sync_weakest: PICKS or SYMBOLS out of range");
  end

endmodule
