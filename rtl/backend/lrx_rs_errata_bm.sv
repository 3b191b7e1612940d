// Errata half of the RS decoder's first stage. It builds the erasure locator
// from the job's candidates one factor a cycle, then runs the remaining
// inversionless Berlekamp-Massey iterations from it, two cycles each, beside
// the errors-only iterations of lrx_rs_bm. It finishes no later than they do,
// and holds its locator, evaluator and checks until the next job starts.

module lrx_rs_errata_bm
  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_start,
    input  logic                                                  i_enable,
    input  erasure_count_t                                        i_count,
    input  logic           [           CW_LENGTH_W-1:0]           i_length,
    input  logic           [           ERASURE_MAX-1:0][GF_W-1:0] i_position,
    input  logic           [             RS_PARITY-1:0][GF_W-1:0] i_syndrome,
    output logic                                                  o_done,
    output erasure_count_t                                        o_erasures,
    output logic                                                  o_success,
    output logic           [              DEGREE_W-1:0]           o_degree,
    output logic           [          ERRATA_TERMS-1:0][GF_W-1:0] o_locator,
    output logic           [ERRATA_EVALUATOR_TERMS-1:0][GF_W-1:0] o_evaluator
);

  localparam int LAST_ITERATION = RS_PARITY - 1;
  localparam int SUM_W = DEGREE_W + 1;
  localparam gf_locator_table_t GF_LOCATOR = gf_locator_table();

  typedef enum logic [2:0] {
    ERRATA_IDLE,
    ERRATA_LOOKUP,
    ERRATA_GAMMA,
    ERRATA_DELTA,
    ERRATA_UPDATE,
    ERRATA_DONE
  } errata_state_e;

  errata_state_e                               state_r;
  errata_state_e                               state_nxt;
  logic           [ ITERATION_W-1:0]           iteration_r;
  logic           [ ITERATION_W-1:0]           iteration_nxt;
  logic                                        enable_r;
  logic                                        enable_nxt;
  erasure_count_t                              count_r;
  erasure_count_t                              count_nxt;
  logic           [ CW_LENGTH_W-1:0]           codeword_length_r;
  logic           [ CW_LENGTH_W-1:0]           codeword_length_nxt;
  logic           [ ERASURE_MAX-1:0][GF_W-1:0] position_r;
  logic           [ ERASURE_MAX-1:0][GF_W-1:0] position_nxt;
  erasure_count_t                              erasures_r;
  erasure_count_t                              erasures_nxt;
  gf_t                                         root_r;
  gf_t                                         root_nxt;
  logic           [ERRATA_TERMS-1:0][GF_W-1:0] locator_r;
  logic           [ERRATA_TERMS-1:0][GF_W-1:0] locator_nxt;
  logic           [ERRATA_TERMS-1:0][GF_W-1:0] helper_r;
  logic           [ERRATA_TERMS-1:0][GF_W-1:0] helper_nxt;
  gf_t                                         gamma_r;
  gf_t                                         gamma_nxt;
  gf_t                                         delta_r;
  gf_t                                         delta_nxt;
  logic           [    DEGREE_W-1:0]           length_r;
  logic           [    DEGREE_W-1:0]           length_nxt;

  erasure_count_t                              erasures_now;
  erasure_count_t                              next_factor;
  gf_t                                         next_root;
  logic           [ERRATA_TERMS-1:0][GF_W-1:0] gamma_product;
  gf_t                                         step_delta;
  logic           [ERRATA_TERMS-1:0][GF_W-1:0] step_locator;
  logic           [    DEGREE_W-1:0]           locator_degree;
  logic           [       SUM_W-1:0]           twice_length;
  logic           [       SUM_W-1:0]           length_limit;

  assign erasures_now = erasures_used(enable_r, count_r, codeword_length_r);
  assign o_done = (state_r == ERRATA_DONE);
  assign o_erasures = erasures_r;
  assign o_degree = length_r;
  assign o_locator = locator_r;

  // Locator of the candidate after the one being multiplied in. Positions
  // are padded to a power of two so that the factor counter stays in range.
  always_comb begin
    logic [(1<<ERASURE_COUNT_W)-1:0][GF_W-1:0] position_window;
    logic [CW_LENGTH_W-1:0] degree_index;
    position_window = '0;
    position_window[ERASURE_MAX-1:0] = position_r;
    next_factor = (state_r == ERRATA_GAMMA) ? ERASURE_COUNT_W'(iteration_r) + 1'b1 : '0;
    degree_index = codeword_length_r - CW_LENGTH_W'(1) - position_window[next_factor];
    next_root = GF_LOCATOR[degree_index];
  end

  // Erasure factor (1 + X x)
  always_comb begin
    for (int j = 0; j < ERRATA_TERMS; j++) begin
      if (j == 0) begin
        gamma_product[j] = locator_r[j];
      end else begin
        gamma_product[j] = locator_r[j] ^ gf_mul(root_r, locator_r[j-1]);
      end
    end
  end

  lrx_rs_bm_step #(
      .TERMS(ERRATA_TERMS)
  ) u_step (
      .i_syndrome (i_syndrome),
      .i_iteration(iteration_r),
      .i_locator  (locator_r),
      .i_helper   (helper_r),
      .i_gamma    (gamma_r),
      .i_delta    (delta_r),
      .o_delta    (step_delta),
      .o_locator  (step_locator)
  );

  // Evaluator, degree and success checks
  always_comb begin
    for (int k = 0; k < ERRATA_EVALUATOR_TERMS; k++) begin
      o_evaluator[k] = '0;
      for (int j = 0; j <= k; j++) begin
        o_evaluator[k] = o_evaluator[k] ^ gf_mul(i_syndrome[k-j], locator_r[j]);
      end
    end
    locator_degree = '0;
    for (int j = 1; j < ERRATA_TERMS; j++) begin
      if (locator_r[j] != '0) begin
        locator_degree = DEGREE_W'(j);
      end
    end
    twice_length = {length_r, 1'b0};
    length_limit = SUM_W'(erasure_limit(codeword_length_r)) + SUM_W'(erasures_r);
    o_success = (erasures_r != '0) && (twice_length <= length_limit) &&
        (locator_degree == length_r);
  end

  // Next state
  always_comb begin
    state_nxt = state_r;
    iteration_nxt = iteration_r;
    enable_nxt = enable_r;
    count_nxt = count_r;
    codeword_length_nxt = codeword_length_r;
    position_nxt = position_r;
    erasures_nxt = erasures_r;
    root_nxt = root_r;
    locator_nxt = locator_r;
    helper_nxt = helper_r;
    gamma_nxt = gamma_r;
    delta_nxt = delta_r;
    length_nxt = length_r;

    if (i_start) begin
      enable_nxt = i_enable;
      count_nxt = i_count;
      codeword_length_nxt = i_length;
      position_nxt = i_position;
      erasures_nxt = '0;
      length_nxt = '0;
      state_nxt = ERRATA_LOOKUP;
    end else begin
      case (state_r)
        ERRATA_IDLE: begin
        end

        // A job that uses no erasure skips the decode. With f = 0 it is the
        // errors-only decode with a tighter length check, so it could only
        // repeat a result the errors-only decode already gives.
        ERRATA_LOOKUP: begin
          erasures_nxt = erasures_now;
          root_nxt = next_root;
          locator_nxt = '0;
          locator_nxt[0] = 8'd1;
          iteration_nxt = '0;
          state_nxt = (erasures_now == '0) ? ERRATA_DONE : ERRATA_GAMMA;
        end

        ERRATA_GAMMA: begin
          locator_nxt = gamma_product;
          helper_nxt = gamma_product;
          root_nxt = next_root;
          iteration_nxt = iteration_r + 1'b1;
          if (ERASURE_COUNT_W'(iteration_r) + 1'b1 == erasures_r) begin
            gamma_nxt  = 8'd1;
            length_nxt = DEGREE_W'(erasures_r);
            state_nxt  = ERRATA_DELTA;
          end
        end

        ERRATA_DELTA: begin
          delta_nxt = step_delta;
          state_nxt = ERRATA_UPDATE;
        end

        ERRATA_UPDATE: begin
          locator_nxt = step_locator;
          if (delta_r != '0 && {1'b0, length_r, 1'b0} <=
              (SUM_W + 1)'(iteration_r) + (SUM_W + 1)'(erasures_r)) begin
            helper_nxt = locator_r;
            length_nxt = DEGREE_W'(iteration_r) + 1'b1 + DEGREE_W'(erasures_r) - length_r;
            gamma_nxt  = delta_r;
          end else begin
            helper_nxt = {helper_r[ERRATA_TERMS-2:0], 8'd0};
          end
          iteration_nxt = iteration_r + 1'b1;
          state_nxt = (iteration_r == ITERATION_W'(LAST_ITERATION)) ? ERRATA_DONE : ERRATA_DELTA;
        end

        ERRATA_DONE: begin
        end

        default: begin
          state_nxt = ERRATA_IDLE;
        end
      endcase
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ERRATA_IDLE;
      iteration_r <= '0;
      erasures_r <= '0;
    end else begin
      state_r <= state_nxt;
      iteration_r <= iteration_nxt;
      erasures_r <= erasures_nxt;
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    enable_r <= enable_nxt;
    count_r <= count_nxt;
    codeword_length_r <= codeword_length_nxt;
    position_r <= position_nxt;
    root_r <= root_nxt;
    locator_r <= locator_nxt;
    helper_r <= helper_nxt;
    gamma_r <= gamma_nxt;
    delta_r <= delta_nxt;
    length_r <= length_nxt;
  end

`ifndef SYNTHESIS
  a_erasures_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) erasures_r <= erasure_limit(
      codeword_length_r
  ));

  a_erasures_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !enable_r |-> erasures_r == '0);

  a_success_needs_erasures :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_success |-> erasures_r != '0);

  a_candidate_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ERRATA_GAMMA |-> position_r[iteration_r] < codeword_length_r);

  a_gamma_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ERRATA_UPDATE |-> gamma_r != '0);

  // The length register is data and is first written by a job's load
  a_length_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ERRATA_IDLE |-> length_r <= DEGREE_W'(RS_PARITY));
`endif

endmodule
