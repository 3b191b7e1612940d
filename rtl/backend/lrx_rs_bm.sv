// First stage of the RS decoder: inversionless Berlekamp-Massey over the six
// syndromes of one job, two cycles an iteration (discrepancy, then update).
// It then forms the evaluator and checks the register length against the
// degree of the locator. The errata decode runs beside it in lrx_rs_errata_bm
// and both results go on together. A job of all-zero syndromes goes straight
// through. The result waits in this stage until the search stage takes it.

module lrx_rs_bm
  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_job_valid,
    input  rs_job_t     i_job,
    output logic        o_job_ready,
    output logic        o_valid,
    output rs_locator_t o_locator,
    input  logic        i_ready
);

  localparam int LAST_ITERATION = RS_PARITY - 1;

  typedef enum logic [2:0] {
    BM_IDLE,
    BM_DELTA,
    BM_UPDATE,
    BM_FINISH,
    BM_DONE
  } bm_state_e;

  bm_state_e                                             state_r;
  bm_state_e                                             state_nxt;
  logic           [           ITERATION_W-1:0]           iteration_r;
  logic           [           ITERATION_W-1:0]           iteration_nxt;
  logic           [             RS_PARITY-1:0][GF_W-1:0] syndrome_r;
  logic           [             RS_PARITY-1:0][GF_W-1:0] syndrome_nxt;
  logic           [         LOCATOR_TERMS-1:0][GF_W-1:0] locator_r;
  logic           [         LOCATOR_TERMS-1:0][GF_W-1:0] locator_nxt;
  logic           [         LOCATOR_TERMS-1:0][GF_W-1:0] helper_r;
  logic           [         LOCATOR_TERMS-1:0][GF_W-1:0] helper_nxt;
  gf_t                                                   gamma_r;
  gf_t                                                   gamma_nxt;
  gf_t                                                   delta_r;
  gf_t                                                   delta_nxt;
  logic           [              DEGREE_W-1:0]           length_r;
  logic           [              DEGREE_W-1:0]           length_nxt;
  rs_locator_t                                           out_r;
  rs_locator_t                                           out_nxt;

  logic                                                  job_take;
  logic                                                  syndrome_zero;
  logic           [                  RS_T-1:0][GF_W-1:0] evaluator;
  logic           [              DEGREE_W-1:0]           locator_degree;

  // Errata decode
  gf_t                                                   step_delta;
  logic           [         LOCATOR_TERMS-1:0][GF_W-1:0] step_locator;
  logic                                                  errata_start;
  logic                                                  errata_done;
  erasure_count_t                                        errata_erasures;
  logic                                                  errata_success;
  logic           [              DEGREE_W-1:0]           errata_degree;
  logic           [          ERRATA_TERMS-1:0][GF_W-1:0] errata_locator;
  logic           [ERRATA_EVALUATOR_TERMS-1:0][GF_W-1:0] errata_evaluator;

  assign o_job_ready = (state_r == BM_IDLE);
  assign job_take = i_job_valid && o_job_ready;
  assign syndrome_zero = (i_job.syndrome == '0);
  assign o_valid = (state_r == BM_DONE);
  assign o_locator = out_r;
  assign errata_start = job_take && !syndrome_zero;

  lrx_rs_errata_bm u_errata (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (errata_start),
      .i_enable   (i_job.erasure_enable),
      .i_count    (i_job.erasure_count),
      .i_length   (i_job.length),
      .i_position (i_job.erasure_position),
      .i_syndrome (syndrome_r),
      .o_done     (errata_done),
      .o_erasures (errata_erasures),
      .o_success  (errata_success),
      .o_degree   (errata_degree),
      .o_locator  (errata_locator),
      .o_evaluator(errata_evaluator)
  );

  lrx_rs_bm_step #(
      .TERMS(LOCATOR_TERMS)
  ) u_step (
      .i_syndrome (syndrome_r),
      .i_iteration(iteration_r),
      .i_locator  (locator_r),
      .i_helper   (helper_r),
      .i_gamma    (gamma_r),
      .i_delta    (delta_r),
      .o_delta    (step_delta),
      .o_locator  (step_locator)
  );

  // Evaluator and degree
  always_comb begin
    evaluator[0] = gf_mul(syndrome_r[0], locator_r[0]);
    evaluator[1] = gf_mul(syndrome_r[1], locator_r[0]) ^ gf_mul(syndrome_r[0], locator_r[1]);
    evaluator[2] = gf_mul(syndrome_r[2], locator_r[0]) ^ gf_mul(syndrome_r[1], locator_r[1]) ^
        gf_mul(syndrome_r[0], locator_r[2]);
    locator_degree = '0;
    for (int j = 1; j < LOCATOR_TERMS; j++) begin
      if (locator_r[j] != '0) begin
        locator_degree = DEGREE_W'(j);
      end
    end
  end

  // Next state
  always_comb begin
    state_nxt = state_r;
    iteration_nxt = iteration_r;
    syndrome_nxt = syndrome_r;
    locator_nxt = locator_r;
    helper_nxt = helper_r;
    gamma_nxt = gamma_r;
    delta_nxt = delta_r;
    length_nxt = length_r;
    out_nxt = out_r;

    case (state_r)
      BM_IDLE: begin
        if (job_take) begin
          syndrome_nxt = i_job.syndrome;
          locator_nxt = '0;
          locator_nxt[0] = 8'd1;
          helper_nxt = '0;
          helper_nxt[0] = 8'd1;
          gamma_nxt = 8'd1;
          length_nxt = '0;
          iteration_nxt = '0;
          out_nxt = '0;
          out_nxt.channel = i_job.channel;
          out_nxt.half = i_job.half;
          out_nxt.final_codeword = i_job.final_codeword;
          out_nxt.length = i_job.length;
          out_nxt.erasure_enable = i_job.erasure_enable;
          state_nxt = syndrome_zero ? BM_DONE : BM_DELTA;
        end
      end

      BM_DELTA: begin
        delta_nxt = step_delta;
        state_nxt = BM_UPDATE;
      end

      BM_UPDATE: begin
        locator_nxt = step_locator;
        if (delta_r != '0 && {length_r, 1'b0} <= (DEGREE_W + 1)'(iteration_r)) begin
          helper_nxt = locator_r;
          length_nxt = DEGREE_W'(iteration_r) + 1'b1 - length_r;
          gamma_nxt  = delta_r;
        end else begin
          helper_nxt = {helper_r[LOCATOR_TERMS-2:0], 8'd0};
        end
        iteration_nxt = iteration_r + 1'b1;
        state_nxt = (iteration_r == ITERATION_W'(LAST_ITERATION)) ? BM_FINISH : BM_DELTA;
      end

      BM_FINISH: begin
        out_nxt.locator = locator_r;
        out_nxt.evaluator = evaluator;
        out_nxt.degree = length_r;
        if (length_r > DEGREE_W'(RS_T) || locator_degree != length_r) begin
          out_nxt.failed = 1'b1;
        end else begin
          out_nxt.search = 1'b1;
        end
        out_nxt.erasures = errata_erasures;
        out_nxt.errata_search = errata_success;
        out_nxt.errata_degree = errata_degree;
        out_nxt.errata_locator = errata_locator;
        out_nxt.errata_evaluator = errata_evaluator;
        state_nxt = BM_DONE;
      end

      BM_DONE: begin
        if (i_ready) begin
          state_nxt = BM_IDLE;
        end
      end

      default: begin
        state_nxt = BM_IDLE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BM_IDLE;
      iteration_r <= '0;
    end else begin
      state_r <= state_nxt;
      iteration_r <= iteration_nxt;
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    syndrome_r <= syndrome_nxt;
    locator_r <= locator_nxt;
    helper_r <= helper_nxt;
    gamma_r <= gamma_nxt;
    delta_r <= delta_nxt;
    length_r <= length_nxt;
    out_r <= out_nxt;
  end

`ifndef SYNTHESIS
  property p_stable_until_taken;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(
        o_locator
    );
  endproperty
  a_stable_until_taken :
  assert property (p_stable_until_taken);

  a_job_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_take |-> i_job.length >= GF_W'(RS_PARITY + 1));

  a_gamma_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BM_UPDATE |-> gamma_r != '0);

  a_failed_or_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> !(o_locator.failed && o_locator.search));

  a_errata_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == BM_FINISH |-> errata_done);

  a_errata_erasures :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_locator.erasures <= erasure_limit(
      o_locator.length
  ));

  a_errata_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_locator.erasure_enable |-> o_locator.erasures == '0 && !o_locator.errata_search);
`endif

endmodule
