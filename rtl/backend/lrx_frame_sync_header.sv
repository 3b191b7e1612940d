// Header decision of a candidate. The 14 header phases are decided again
// against the candidate's frame frequency, and each symbol's second choice
// flips one header bit, whose syndrome change is its column. The header is
// taken as decided when its syndrome is zero, or with the second choices of
// the one pattern whose columns cancel the syndrome, where the patterns are
// every single and pair of eligible symbols and every triple of the four
// weakest, and refused when no pattern or more than one passes.

module lrx_frame_sync_header
  import lrx_pkg::*;
#(
    parameter int SYMBOLS = 14,
    parameter int FINE_PHASE_W = 10
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_hold,
    input  logic                                          i_valid,
    input  logic         [ SYMBOLS-1:0][FINE_PHASE_W-1:0] i_phases,
    input  angle_t                                        i_frequency,
    output logic                                          o_pass,
    output logic                                          o_corrected,
    output logic         [LENGTH_W-1:0]                   o_length,
    output logic         [  TYPE_W-1:0]                   o_frame_type,
    output logic         [   SEQ_W-1:0]                   o_frame_sequence,
    output logic         [         1:0]                   o_first_bits,
    output reliability_t [         1:0]                   o_first_reliability
);

  import lrx_tables_pkg::SECTOR_TO_GRAY;
  import lrx_tables_pkg::HEADER_COLUMN;

  localparam int STREAM_W = 3 * SYMBOLS;
  localparam int PAIRS = SYMBOLS * (SYMBOLS - 1) / 2;
  localparam int WEAKEST = 4;
  localparam int RANK_W = $clog2(SYMBOLS);
  localparam int OFFSET_W = ANGLE_W - 3;
  localparam int GROUP_SIZE = 7;
  localparam int GROUPS = (SYMBOLS + PAIRS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int PROTECTED_BITS = LENGTH_W + TYPE_W + SEQ_W;
  localparam int FIRST_BITS = STREAM_W - HEADER_BITS;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_PRESET = 16'hFFFF;
  localparam angle_t HALF_SECTOR = angle_t'(4096);
  localparam int LAST = SYMBOLS - 1;
  localparam reliability_t RELIABLE = reliability_t'(REL_MAX);

  // Header bit b is stream bit STREAM_W - 1 - b, so symbol j, the oldest
  // first, fills stream bits 3 * (SYMBOLS - j) - 1 down to 3 * (SYMBOLS - j - 1)
  typedef logic [STREAM_W-1:0] stream_t;

  // Columns by stream bit, zero for the two payload bits
  function automatic logic [STREAM_W-1:0][CRC_W-1:0] stream_columns();
    stream_columns = '0;
    for (int header_bit = 0; header_bit < HEADER_BITS; header_bit++) begin
      stream_columns[STREAM_W-1-header_bit] = HEADER_COLUMN[header_bit];
    end
  endfunction

  localparam logic [STREAM_W-1:0][CRC_W-1:0] COLUMN = stream_columns();
  localparam stream_t HEADER_MASK = {{HEADER_BITS{1'b1}}, {FIRST_BITS{1'b0}}};

  // Pairs in the order (0, 1), (0, 2) .. (0, 13), (1, 2) .. (12, 13)
  function automatic int pair_index(input int first, input int second);
    return first * (2 * SYMBOLS - first - 1) / 2 + second - first - 1;
  endfunction

  function automatic logic [CRC_W-1:0] column_of(input stream_t flip, input int symbol);
    column_of = '0;
    for (int place = 0; place < 3; place++) begin
      if (flip[3*(SYMBOLS-1-symbol)+place]) begin
        column_of = column_of | COLUMN[3*(SYMBOLS-1-symbol)+place];
      end
    end
  endfunction

  // Stage 1: phases and the reference of the decision
  logic [SYMBOLS-1:0][FINE_PHASE_W-1:0] phase_r;
  angle_t reference_r;

  // Stage 2: decided symbols, the bit each second choice flips, edge distances
  angle_t position[SYMBOLS];
  stream_t decided;
  stream_t second_flip;
  logic [SYMBOLS-1:0][OFFSET_W-1:0] edge_distance;
  stream_t decided_r2;
  stream_t flip_r2;
  logic [SYMBOLS-1:0][OFFSET_W-1:0] edge_distance_r2;
  reliability_t last_margin;
  reliability_t last_margin_r2;

  // Stage 3: syndrome and the order of the edge distances
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] syndrome;
  logic [PAIRS-1:0] first_weaker;
  logic [CRC_W-1:0] syndrome_r3;
  logic [PAIRS-1:0] first_weaker_r3;
  stream_t decided_r3;
  stream_t flip_r3;
  reliability_t last_margin_r3;

  // Stage 4: single and pair compares, the four weakest symbols
  logic [SYMBOLS-1:0] eligible;
  logic [SYMBOLS-1:0][CRC_W-1:0] symbol_column;
  logic [SYMBOLS-1:0] single_pass;
  logic [PAIRS-1:0] pair_pass;
  logic [SYMBOLS-1:0] weakest;
  logic empty_pass_r4;
  logic [SYMBOLS-1:0] single_pass_r4;
  logic [PAIRS-1:0] pair_pass_r4;
  logic [SYMBOLS-1:0] weakest_r4;
  logic [CRC_W-1:0] syndrome_r4;
  stream_t decided_r4;
  stream_t flip_r4;
  reliability_t last_margin_r4;

  // Stage 5: triple compares, single and pair count, symbols to flip
  logic [CRC_W-1:0] weakest_column;
  logic [SYMBOLS-1:0] triple_pass;
  logic [GROUPS*GROUP_SIZE-1:0] patterns;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_many;
  logic [SYMBOLS-1:0] flip_symbol;
  logic empty_pass_r5;
  logic [GROUPS-1:0] group_any_r5;
  logic [GROUPS-1:0] group_many_r5;
  logic [SYMBOLS-1:0] flip_symbol_r5;
  logic [SYMBOLS-1:0] triple_pass_r5;
  logic [SYMBOLS-1:0] weakest_r5;
  stream_t decided_r5;
  stream_t flip_r5;
  reliability_t last_margin_r5;

  // Stage 6: checked header
  logic many_groups;
  logic many_triples;
  logic any_pattern;
  logic exactly_one;
  logic corrected;
  logic [SYMBOLS-1:0] flip_all;
  stream_t flip_mask;
  // The CRC field has done its job by then
  /* verilator lint_off UNUSEDSIGNAL */
  stream_t checked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic crc_pass_r6;
  logic corrected_r6;
  logic [PROTECTED_BITS-1:0] fields_r6;
  logic [FIRST_BITS-1:0] first_bits_r6;
  reliability_t [FIRST_BITS-1:0] first_reliability;
  reliability_t [FIRST_BITS-1:0] first_reliability_r6;

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      phase_r     <= i_phases;
      reference_r <= i_frequency - HALF_SECTOR;
    end
  end

  // Sector decision against the frame frequency
  always_comb begin
    logic [2:0] sector;
    logic [2:0] neighbour;
    logic [OFFSET_W-1:0] offset;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      position[symbol] = {phase_r[symbol], (ANGLE_W - FINE_PHASE_W)'(0)} - reference_r;
      sector = position[symbol][ANGLE_W-1-:3];
      offset = position[symbol][OFFSET_W-1:0];
      neighbour = offset[OFFSET_W-1] ? sector + 3'd1 : sector - 3'd1;
      decided[3*(SYMBOLS-1-symbol)+:3] = SECTOR_TO_GRAY[sector];
      second_flip[3*(SYMBOLS-1-symbol)+:3] = SECTOR_TO_GRAY[sector] ^ SECTOR_TO_GRAY[neighbour];
      edge_distance[symbol] = offset[OFFSET_W-1] ? -offset : offset;
    end
  end

  // Margin of the lock decision, whose b1 and b2 are the first payload bits
  assign last_margin = edge_distance[LAST][OFFSET_W-1] ? RELIABLE :
      edge_distance[LAST][OFFSET_W-2-:REL_W];

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      decided_r2       <= decided;
      flip_r2          <= second_flip;
      edge_distance_r2 <= edge_distance;
      last_margin_r2   <= last_margin;
    end
  end

  // Syndrome: CRC-16 of the protected bits, MSB first, against the received CRC
  always_comb begin
    crc = CRC_PRESET;
    for (int index = STREAM_W - 1; index > STREAM_W - 1 - PROTECTED_BITS; index--) begin
      if (crc[CRC_W-1] ^ decided_r2[index]) begin
        crc = {crc[CRC_W-2:0], 1'b0} ^ CRC_POLY;
      end else begin
        crc = {crc[CRC_W-2:0], 1'b0};
      end
    end
  end

  assign syndrome = crc ^ decided_r2[STREAM_W-1-PROTECTED_BITS-:CRC_W];

  // The older symbol of a pair comes first only when it is strictly nearer
  // its edge, because a tie goes to the newer one
  always_comb begin
    for (int first = 0; first < SYMBOLS; first++) begin
      for (int second = first + 1; second < SYMBOLS; second++) begin
        first_weaker[pair_index(first, second)] = edge_distance_r2[first] <
            edge_distance_r2[second];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      syndrome_r3     <= syndrome;
      first_weaker_r3 <= first_weaker;
      decided_r3      <= decided_r2;
      flip_r3         <= flip_r2;
      last_margin_r3  <= last_margin_r2;
    end
  end

  // Singles and pairs of eligible symbols
  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      eligible[symbol] = |(flip_r3[3*(SYMBOLS-1-symbol)+:3] & HEADER_MASK[3*(SYMBOLS-1-symbol)+:3]);
      symbol_column[symbol] = column_of(flip_r3, symbol);
      single_pass[symbol] = eligible[symbol] && syndrome_r3 == symbol_column[symbol];
    end
    for (int first = 0; first < SYMBOLS; first++) begin
      for (int second = first + 1; second < SYMBOLS; second++) begin
        pair_pass[pair_index(first, second)] = eligible[first] && eligible[second] &&
            (syndrome_r3 ^ symbol_column[first] ^ symbol_column[second]) == '0;
      end
    end
  end

  // A symbol is among the four weakest when fewer than four eligible symbols
  // come before it
  always_comb begin
    logic [RANK_W-1:0] rank;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      rank = '0;
      for (int other = 0; other < SYMBOLS; other++) begin
        if (other < symbol) begin
          rank = rank + RANK_W'(eligible[other] && first_weaker_r3[pair_index(other, symbol)]);
        end else if (other > symbol) begin
          rank = rank + RANK_W'(eligible[other] && !first_weaker_r3[pair_index(symbol, other)]);
        end
      end
      weakest[symbol] = eligible[symbol] && rank < RANK_W'(WEAKEST);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      empty_pass_r4  <= syndrome_r3 == '0;
      single_pass_r4 <= single_pass;
      pair_pass_r4   <= pair_pass;
      weakest_r4     <= weakest;
      syndrome_r4    <= syndrome_r3;
      decided_r4     <= decided_r3;
      flip_r4        <= flip_r3;
      last_margin_r4 <= last_margin_r3;
    end
  end

  // Triples of the four weakest, each named by the weak symbol it leaves out
  always_comb begin
    weakest_column = '0;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      if (weakest_r4[symbol]) begin
        weakest_column = weakest_column ^ column_of(flip_r4, symbol);
      end
    end
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      triple_pass[symbol] = weakest_r4[symbol] &&
          (syndrome_r4 ^ weakest_column ^ column_of(flip_r4, symbol)) == '0;
    end
  end

  // Passing singles and pairs counted as none, one or more in groups of
  // seven, and every symbol that a passing single or pair flips
  assign patterns = (GROUPS * GROUP_SIZE)'({pair_pass_r4, single_pass_r4});

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group]  = |patterns[GROUP_SIZE*group+:GROUP_SIZE];
      group_many[group] = 1'b0;
      for (int first = 0; first < GROUP_SIZE; first++) begin
        for (int second = first + 1; second < GROUP_SIZE; second++) begin
          group_many[group] = group_many[group] || (patterns[GROUP_SIZE*group+first] &&
              patterns[GROUP_SIZE*group+second]);
        end
      end
    end
  end

  always_comb begin
    flip_symbol = single_pass_r4;
    for (int first = 0; first < SYMBOLS; first++) begin
      for (int second = first + 1; second < SYMBOLS; second++) begin
        flip_symbol[first]  = flip_symbol[first] || pair_pass_r4[pair_index(first, second)];
        flip_symbol[second] = flip_symbol[second] || pair_pass_r4[pair_index(first, second)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      empty_pass_r5  <= empty_pass_r4;
      group_any_r5   <= group_any;
      group_many_r5  <= group_many;
      flip_symbol_r5 <= flip_symbol;
      triple_pass_r5 <= triple_pass;
      weakest_r5     <= weakest_r4;
      decided_r5     <= decided_r4;
      flip_r5        <= flip_r4;
      last_margin_r5 <= last_margin_r4;
    end
  end

  // Exactly one pattern, or the decided header when its syndrome is zero
  always_comb begin
    many_groups  = 1'b0;
    many_triples = 1'b0;
    for (int first = 0; first < GROUPS; first++) begin
      for (int second = first + 1; second < GROUPS; second++) begin
        many_groups = many_groups || (group_any_r5[first] && group_any_r5[second]);
      end
    end
    for (int first = 0; first < SYMBOLS; first++) begin
      for (int second = first + 1; second < SYMBOLS; second++) begin
        many_triples = many_triples || (triple_pass_r5[first] && triple_pass_r5[second]);
      end
    end
  end

  assign any_pattern = |group_any_r5 || |triple_pass_r5;
  assign exactly_one = any_pattern && !(|group_many_r5) && !many_groups && !many_triples &&
      !(|group_any_r5 && |triple_pass_r5);
  assign corrected = !empty_pass_r5 && exactly_one;
  assign flip_all = flip_symbol_r5 | (weakest_r5 & ~triple_pass_r5 & {SYMBOLS{|triple_pass_r5}});

  for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : gen_flip
    assign flip_mask[3*(SYMBOLS-1-symbol)+:3] = flip_r5[3*(SYMBOLS-1-symbol)+:3] &
        {3{corrected && flip_all[symbol]}};
  end

  assign checked = decided_r5 ^ flip_mask;

  // The bit that the lock decision's second choice flips is its weak bit.
  // Only b0 can be flipped by a pattern, so b1 and b2 keep their decision.
  for (genvar place = 0; place < FIRST_BITS; place++) begin : gen_first_reliability
    assign first_reliability[place] = flip_r5[place] ? last_margin_r5 : RELIABLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_hold) begin
      crc_pass_r6          <= empty_pass_r5 || exactly_one;
      corrected_r6         <= corrected;
      fields_r6            <= checked[STREAM_W-1-:PROTECTED_BITS];
      first_bits_r6        <= checked[FIRST_BITS-1:0];
      first_reliability_r6 <= first_reliability;
    end
  end

  // Fields and length
  assign o_length = fields_r6[PROTECTED_BITS-1-:LENGTH_W];
  assign o_frame_type = fields_r6[PROTECTED_BITS-LENGTH_W-1-:TYPE_W];
  assign o_frame_sequence = fields_r6[SEQ_W-1:0];
  assign o_first_bits = first_bits_r6;
  assign o_first_reliability = first_reliability_r6;
  assign o_corrected = corrected_r6;
  assign o_pass = crc_pass_r6 && o_length >= LENGTH_W'(MIN_FRAME_BYTES) &&
      o_length <= LENGTH_W'(MAX_FRAME_BYTES);

`ifndef SYNTHESIS
  // Stages that hold a decision, for the checks only
  logic [4:0] valid_r;
  logic corrected_count_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (!i_hold) begin
      valid_r <= {valid_r[3:0], i_valid};
    end
  end

  always_comb begin
    int count;
    count = 0;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      count = count + int'(flip_all[symbol]);
    end
    corrected_count_ok = !corrected || (count >= 1 && count <= 3);
  end

  for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : gen_symbol_checks
    second_choice_one_bit_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $onehot(
        flip_r2[3*symbol+:3]
    ))
    else $error("lrx_frame_sync_header: a second choice does not flip exactly one bit");
  end

  weakest_four_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[3] |-> $countones(
      weakest_r4
  ) == WEAKEST)
  else $error("lrx_frame_sync_header: other than four weakest symbols");

  // Distance 4 of the code: a zero syndrome leaves no other pattern, and a
  // single never passes with a pair
  zero_syndrome_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[3] && empty_pass_r4 |-> single_pass_r4 == '0 && pair_pass_r4 == '0)
  else $error("lrx_frame_sync_header: a pattern passed beside a zero syndrome");

  single_or_pair_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[3] |-> !(|single_pass_r4 && |pair_pass_r4))
  else $error("lrx_frame_sync_header: a single and a pair passed together");

  first_reliability_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[4] |-> first_reliability[0] == RELIABLE ||
                   first_reliability[1] == RELIABLE)
  else $error("lrx_frame_sync_header: both payload bits of the lock decision are weak");

  corrected_pattern_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[4] |-> corrected_count_ok)
  else $error("lrx_frame_sync_header: a corrected header flips other than one to three symbols");
`endif

endmodule
