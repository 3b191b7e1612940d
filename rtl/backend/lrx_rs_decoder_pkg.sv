// GF(2^8) arithmetic and types shared by the RS decoder and the payload unit
package lrx_rs_decoder_pkg;

  import lrx_pkg::*;

  localparam logic [GF_W:0] GF_POLY = 9'h11D;
  localparam int GF_SIZE = 1 << GF_W;
  localparam int GF_ORDER = GF_SIZE - 1;
  localparam int LOCATOR_TERMS = RS_T + 1;
  localparam int CW_LENGTH_W = GF_W;
  localparam int DEGREE_W = $clog2(RS_PARITY + 1);
  localparam int ITERATION_W = $clog2(RS_PARITY);

  typedef logic [GF_SIZE-1:0][GF_W-1:0] gf_table_t;
  typedef logic [GF_ORDER-1:0][GF_W-1:0] gf_power_table_t;

  // Product in GF(2^8)
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*GF_W-2:0] wide;
    wide = '0;
    for (int bit_index = 0; bit_index < GF_W; bit_index++) begin
      if (b[bit_index]) begin
        wide = wide ^ ((2 * GF_W - 1)'(a) << bit_index);
      end
    end
    for (int bit_index = 2 * GF_W - 2; bit_index >= GF_W; bit_index--) begin
      if (wide[bit_index]) begin
        wide = wide ^ ((2 * GF_W - 1)'(GF_POLY) << (bit_index - GF_W));
      end
    end
    return wide[GF_W-1:0];
  endfunction

  // Product with alpha
  function automatic gf_t gf_times_alpha(gf_t a);
    return {a[GF_W-2:0], 1'b0} ^ (a[GF_W-1] ? GF_POLY[GF_W-1:0] : '0);
  endfunction

  // Powers of alpha, built once so that constant lookups need no loops
  function automatic gf_power_table_t gf_power_table();
    gf_power_table_t powers;
    powers[0] = 8'd1;
    for (int exponent = 1; exponent < GF_ORDER; exponent++) begin
      powers[exponent] = gf_times_alpha(powers[exponent-1]);
    end
    return powers;
  endfunction

  localparam gf_power_table_t GF_POWERS = gf_power_table();

  // alpha**exponent for constants, exponent taken modulo 255
  function automatic gf_t gf_alpha_power(int exponent);
    int steps;
    steps = exponent % GF_ORDER;
    if (steps < 0) begin
      steps = steps + GF_ORDER;
    end
    return GF_POWERS[steps];
  endfunction

  // Multiplicative inverses, entry 0 unused and zero
  function automatic gf_table_t gf_inverse_table();
    gf_table_t table_value;
    table_value = '0;
    for (int exponent = 0; exponent < GF_ORDER; exponent++) begin
      table_value[GF_POWERS[exponent]] = GF_POWERS[(GF_ORDER-exponent)%GF_ORDER];
    end
    return table_value;
  endfunction

  // Syndromes kept unused as a check by the errata decode, by codeword length
  localparam int CHECK_W = 2;
  localparam int CHECK_THREE_BELOW = 13;
  localparam int CHECK_TWO_BELOW = 75;

  function automatic logic [CHECK_W-1:0] check_syndromes(logic [CW_LENGTH_W-1:0] length);
    if (length < CW_LENGTH_W'(CHECK_THREE_BELOW)) return CHECK_W'(3);
    if (length < CW_LENGTH_W'(CHECK_TWO_BELOW)) return CHECK_W'(2);
    return CHECK_W'(1);
  endfunction

  // Erasures the errata decode may use, 6 - M(n)
  function automatic erasure_count_t erasure_limit(logic [CW_LENGTH_W-1:0] length);
    return erasure_count_t'(RS_PARITY) - erasure_count_t'(check_syndromes(length));
  endfunction

  // Erasures used by the errata decode of a job, none when erasure decoding is off
  function automatic erasure_count_t erasures_used(logic enable, erasure_count_t count,
                                                   logic [CW_LENGTH_W-1:0] length);
    if (!enable) return '0;
    if (count > erasure_limit(length)) return erasure_limit(length);
    return count;
  endfunction

  // Errata locator and evaluator sizes
  localparam int ERRATA_TERMS = ERASURE_MAX + 1;
  localparam int ERRATA_EVALUATOR_TERMS = ERASURE_MAX;

  // Locator of a degree index, padded so that index 255 reads alpha^0 too
  typedef logic [GF_SIZE-1:0][GF_W-1:0] gf_locator_table_t;

  function automatic gf_locator_table_t gf_locator_table();
    gf_locator_table_t table_value;
    for (int exponent = 0; exponent < GF_SIZE; exponent++) begin
      table_value[exponent] = GF_POWERS[exponent%GF_ORDER];
    end
    return table_value;
  endfunction

  // Berlekamp-Massey result handed to the search stage
  typedef struct packed {
    chan_t                                       channel;
    logic                                        half;
    logic                                        final_codeword;
    logic [CW_LENGTH_W-1:0]                      length;
    logic                                        search;
    logic                                        failed;
    logic [DEGREE_W-1:0]                         degree;
    logic [LOCATOR_TERMS-1:0][GF_W-1:0]          locator;
    logic [RS_T-1:0][GF_W-1:0]                   evaluator;
    logic                                        erasure_enable;
    erasure_count_t                              erasures;
    logic                                        errata_search;
    logic [DEGREE_W-1:0]                         errata_degree;
    logic [ERRATA_TERMS-1:0][GF_W-1:0]           errata_locator;
    logic [ERRATA_EVALUATOR_TERMS-1:0][GF_W-1:0] errata_evaluator;
  } rs_locator_t;

endpackage
