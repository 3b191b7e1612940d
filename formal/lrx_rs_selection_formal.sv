// Selection of the RS decoder between its errors-only and errata decodes,
// checked on the whole decoder against a reference of the jobs in flight
module lrx_rs_selection_formal
  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_job_valid,
    input  rs_job_t    i_job,
    output logic       o_job_ready,
    output logic       o_result_valid,
    output rs_result_t o_result,
    input  logic       i_result_ready
);

  localparam int IN_FLIGHT_MAX = 3;
  localparam int COUNT_W = 2;
  localparam int SLOTS = 8;
  localparam int FORNEY_LAST_W = 3;
  localparam gf_table_t INVERSE = gf_inverse_table();

  // State encodings of the three controllers
  localparam int BM_IDLE = 0;
  localparam int BM_DELTA = 1;
  localparam int BM_UPDATE = 2;
  localparam int BM_FINISH = 3;
  localparam int BM_DONE = 4;
  localparam int ERRATA_IDLE = 0;
  localparam int ERRATA_LOOKUP = 1;
  localparam int ERRATA_DONE = 5;
  localparam int CHIEN_IDLE = 0;
  localparam int CHIEN_SEARCH = 1;
  localparam int CHIEN_COLLECT = 2;
  localparam int CHIEN_FORNEY = 3;
  localparam int CHIEN_OUTPUT = 4;

  // M(n) and the erasures a job may use, from the table of the specification
  function automatic logic [2:0] checks_of(logic [CW_LENGTH_W-1:0] length);
    if (length <= 8'd12) return 3'd3;
    if (length <= 8'd74) return 3'd2;
    return 3'd1;
  endfunction

  function automatic erasure_count_t limit_of(logic [CW_LENGTH_W-1:0] length);
    return erasure_count_t'(3'(RS_PARITY) - checks_of(length));
  endfunction

  function automatic erasure_count_t used_of(logic enable, erasure_count_t count,
                                             logic [CW_LENGTH_W-1:0] length);
    if (!enable) return '0;
    return (count < limit_of(length)) ? count : limit_of(length);
  endfunction

  function automatic gf_t forney(gf_t value, gf_t odd);
    return gf_mul(value, INVERSE[odd]);
  endfunction

  typedef struct packed {
    chan_t                  channel;
    logic                   half;
    logic                   final_codeword;
    logic [CW_LENGTH_W-1:0] length;
    logic                   zero;
    erasure_count_t         used;
  } flight_t;

  logic job_take;
  logic result_take;

  lrx_rs_decoder u_dec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (i_job_valid),
      .i_job         (i_job),
      .o_job_ready   (o_job_ready),
      .o_result_valid(o_result_valid),
      .o_result      (o_result),
      .i_result_ready(i_result_ready)
  );

  assign job_take = i_job_valid && o_job_ready;
  assign result_take = o_result_valid && i_result_ready;

  // Jobs in flight, oldest first
  flight_t [IN_FLIGHT_MAX-1:0] flight_r;
  logic    [      COUNT_W-1:0] flight_count_r;
  flight_t                     flight_in;

  always_comb begin
    flight_in.channel = i_job.channel;
    flight_in.half = i_job.half;
    flight_in.final_codeword = i_job.final_codeword;
    flight_in.length = i_job.length;
    flight_in.zero = (i_job.syndrome == '0);
    flight_in.used = used_of(i_job.erasure_enable, i_job.erasure_count, i_job.length);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_count_r <= '0;
    end else begin
      flight_count_r <= flight_count_r + COUNT_W'(job_take) - COUNT_W'(result_take);
    end
  end

  always_ff @(posedge i_clk) begin
    flight_t [IN_FLIGHT_MAX:0] shifted;
    shifted = {flight_in, flight_r};
    if (result_take) begin
      shifted = {flight_in, flight_in, flight_r[IN_FLIGHT_MAX-1:1]};
    end
    for (int slot = 0; slot < IN_FLIGHT_MAX; slot++) begin
      if (job_take && COUNT_W'(slot) == flight_count_r - COUNT_W'(result_take)) begin
        shifted[slot] = flight_in;
      end
    end
    flight_r <= shifted[IN_FLIGHT_MAX-1:0];
  end

  // Where each stage's job sits in the list
  logic               bm_busy;
  logic               chien_busy;
  logic [COUNT_W-1:0] chien_slot;
  logic [COUNT_W-1:0] bm_slot;
  flight_t            head;
  flight_t            chien_job;
  flight_t            bm_job;

  assign bm_busy = (u_dec.u_bm.state_r != BM_IDLE);
  assign chien_busy = (u_dec.u_chien.state_r != CHIEN_IDLE);
  assign chien_slot = COUNT_W'(u_dec.u_chien.out_valid_r);
  assign bm_slot = chien_slot + COUNT_W'(chien_busy);
  assign head = flight_r[0];
  assign chien_job = flight_r[chien_slot];
  assign bm_job = flight_r[bm_slot];

  // Reference selection, from the stage-1 results and the root sets
  rs_locator_t                              job;
  logic                                     errors_ok;
  logic                                     errata_ok;
  logic                                     errata_taken;
  logic                                     stray_root;
  logic        [FORNEY_LAST_W-1:0]          forney_last;
  logic        [        SLOTS-1:0][GF_W-1:0] selected_odd;
  logic        [        SLOTS-1:0][GF_W-1:0] selected_value;
  logic        [  ERASURE_MAX-1:0][GF_W-1:0] value_of;
  rs_result_t                               expected;
  rs_result_t                               expected_errors_only;
  rs_result_t                               errors_only_correction;

  assign job = u_dec.u_chien.job_r;

  always_comb begin
    errors_ok = job.search && u_dec.u_chien.root_count_r == 3'(job.degree);
    errata_ok = job.errata_search && u_dec.u_chien.errata_count_r == 3'(job.errata_degree);
    errata_taken = !errors_ok && errata_ok;
    // Some errors-only root is not an errata root, by position. It is
    // meaningful only while every root found so far has its slot.
    stray_root = 1'b0;
    for (int slot = 0; slot < RS_T; slot++) begin
      if (slot < int'(u_dec.u_chien.root_count_r)) begin
        logic nested;
        nested = 1'b0;
        for (int other = 0; other < ERASURE_MAX; other++) begin
          if (other < int'(u_dec.u_chien.errata_count_r)
              && u_dec.u_chien.errata_position_r[other] == u_dec.u_chien.root_position_r[slot]) begin
            nested = 1'b1;
          end
        end
        if (!nested) stray_root = 1'b1;
      end
    end
    forney_last = errata_taken ? FORNEY_LAST_W'(ERASURE_MAX) : FORNEY_LAST_W'(RS_T);
    selected_odd = '0;
    selected_value = '0;
    if (errata_taken) begin
      selected_odd[ERASURE_MAX-1:0] = u_dec.u_chien.errata_odd_r;
      selected_value[ERASURE_MAX-1:0] = u_dec.u_chien.errata_value_r;
    end else begin
      selected_odd[RS_T-1:0] = u_dec.u_chien.root_odd_r;
      selected_value[RS_T-1:0] = u_dec.u_chien.root_value_r;
    end
    // Error values of the selected roots. An errors-only correction is
    // expected only when the errata correction is not taken, so the errors-only
    // values need no copy of their own.
    for (int slot = 0; slot < ERASURE_MAX; slot++) begin
      value_of[slot] = forney(selected_value[slot], selected_odd[slot]);
    end

    errors_only_correction = '0;
    errors_only_correction.channel = chien_job.channel;
    errors_only_correction.half = chien_job.half;
    errors_only_correction.final_codeword = chien_job.final_codeword;
    errors_only_correction.count = CORRECTION_COUNT_W'(job.degree);
    for (int slot = 0; slot < RS_T; slot++) begin
      if (slot < int'(job.degree)) begin
        errors_only_correction.position[slot] = u_dec.u_chien.root_position_r[slot];
        errors_only_correction.value[slot] = value_of[slot];
      end
    end

    // Release 1.1: the errors-only correction or a plain failure
    expected_errors_only = '0;
    expected_errors_only.channel = chien_job.channel;
    expected_errors_only.half = chien_job.half;
    expected_errors_only.final_codeword = chien_job.final_codeword;
    if (!chien_job.zero) begin
      if (errors_ok) expected_errors_only = errors_only_correction;
      else expected_errors_only.failed = 1'b1;
    end

    // The selection table of the specification
    expected = expected_errors_only;
    if (!chien_job.zero && errors_ok && errata_ok && stray_root) begin
      expected = '0;
      expected.channel = chien_job.channel;
      expected.half = chien_job.half;
      expected.final_codeword = chien_job.final_codeword;
      expected.failed = 1'b1;
      expected.conflict = 1'b1;
    end
    if (!chien_job.zero && errata_taken) begin
      expected.failed = 1'b0;
      expected.errata = 1'b1;
      expected.count = CORRECTION_COUNT_W'(job.errata_degree);
      for (int slot = 0; slot < ERASURE_MAX; slot++) begin
        if (slot < int'(job.errata_degree)) begin
          expected.position[slot] = u_dec.u_chien.errata_position_r[slot];
          expected.value[slot] = value_of[slot];
        end
      end
    end
  end

  // What was selected for the result in the output register
  rs_result_t expected_r;
  rs_result_t expected_errors_only_r;
  logic       errata_ok_r;

  always_ff @(posedge i_clk) begin
    if (u_dec.u_chien.select_now) begin
      expected_r <= expected;
      expected_errors_only_r <= expected_errors_only;
      errata_ok_r <= errata_ok;
    end
  end

  logic head_disabled;
  assign head_disabled = (head.used == '0);

  // Degree of the errata locator in the errata unit
  logic [DEGREE_W-1:0] errata_locator_degree;

  always_comb begin
    errata_locator_degree = '0;
    for (int term = 1; term < ERRATA_TERMS; term++) begin
      if (u_dec.u_bm.u_errata.locator_r[term] != '0) errata_locator_degree = DEGREE_W'(term);
    end
  end

  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

`ifdef FORMAL
  initial past_valid_r = 1'b0;

  // Start in reset, and every job of a legal length
  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
    if (job_take) assume (i_job.length > 8'(RS_PARITY));
  end

  // The lane results are cut points. A root is found only inside the
  // shortened length, as the lanes' range check makes sure.
  always_comb begin
    if (u_dec.u_chien.eval_valid_r) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (u_dec.u_chien.eval_hit_r[lane] || u_dec.u_chien.eval_errata_hit_r[lane]) begin
          assume (9'(u_dec.u_chien.eval_base_r) + 9'(lane) < 9'(job.length));
        end
      end
    end
  end

  // Degree indices whose roots have been collected
  logic [8:0] swept;
  assign swept = u_dec.u_chien.eval_valid_r ? 9'(u_dec.u_chien.eval_base_r) : u_dec.u_chien.base_r;

  // Results
  always_comb begin
    if (past_valid_r && i_rst_n && o_result_valid) begin
      assert (o_result.channel == head.channel && o_result.half == head.half
              && o_result.final_codeword == head.final_codeword);
      assert (o_result == expected_r);
      if (head_disabled) begin
        assert (!o_result.errata && !o_result.conflict);
        assert (o_result == expected_errors_only_r);
      end
      if (o_result.conflict) assert (o_result.failed && o_result.count == '0);
      assert (o_result.count <= CORRECTION_COUNT_W'(ERASURE_MAX));
      if (!o_result.errata) assert (o_result.count <= CORRECTION_COUNT_W'(RS_T));
      if (o_result.errata) begin
        assert (errata_ok_r && !o_result.failed);
        assert (o_result.count <= CORRECTION_COUNT_W'(limit_of(head.length)));
      end
    end
  end

  // Erasures used, and the three checks of a successful errata locator
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      if (chien_busy) begin
        assert (job.erasures == (chien_job.zero ? '0 : chien_job.used));
        assert (job.erasures <= limit_of(chien_job.length));
      end
      if (u_dec.u_bm.state_r == BM_FINISH && u_dec.u_bm.errata_success) begin
        assert (u_dec.u_bm.errata_erasures != '0);
        assert ({1'b0, u_dec.u_bm.errata_degree, 1'b0} <=
                5'(limit_of(bm_job.length)) + 5'(u_dec.u_bm.errata_erasures));
        assert (errata_locator_degree == u_dec.u_bm.errata_degree);
      end
    end
  end

  // Strengthening for induction: the list against the stages
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      assert (u_dec.u_bm.state_r <= BM_DONE);
      assert (u_dec.u_chien.state_r <= CHIEN_OUTPUT);
      assert (u_dec.u_bm.u_errata.state_r <= ERRATA_DONE);
      assert (32'(flight_count_r) == 32'(bm_busy) + 32'(chien_busy)
              + 32'(u_dec.u_chien.out_valid_r));
      for (int slot = 0; slot < IN_FLIGHT_MAX; slot++) begin
        if (COUNT_W'(slot) < flight_count_r) begin
          assert (flight_r[slot].used <= limit_of(flight_r[slot].length));
          assert (flight_r[slot].length > 8'(RS_PARITY));
        end
      end

      // Stage 1 while iterating
      if (u_dec.u_bm.state_r inside {BM_DELTA, BM_UPDATE, BM_FINISH}) begin
        assert (!bm_job.zero);
        assert (!u_dec.u_bm.out_r.failed && !u_dec.u_bm.out_r.search);
        assert (u_dec.u_bm.u_errata.codeword_length_r == bm_job.length);
        assert (used_of(u_dec.u_bm.u_errata.enable_r, u_dec.u_bm.u_errata.count_r,
                        u_dec.u_bm.u_errata.codeword_length_r) == bm_job.used);
        assert (u_dec.u_bm.u_errata.state_r != ERRATA_IDLE);
        if (u_dec.u_bm.u_errata.state_r == ERRATA_LOOKUP) begin
          assert (u_dec.u_bm.state_r == BM_DELTA && u_dec.u_bm.iteration_r == '0);
        end else begin
          assert (u_dec.u_bm.u_errata.erasures_r == bm_job.used);
        end
      end
      if (bm_busy) begin
        assert (u_dec.u_bm.out_r.channel == bm_job.channel && u_dec.u_bm.out_r.half == bm_job.half
                && u_dec.u_bm.out_r.final_codeword == bm_job.final_codeword
                && u_dec.u_bm.out_r.length == bm_job.length);
      end
      if (u_dec.u_bm.state_r == BM_DONE) begin
        assert (u_dec.u_bm.out_r.erasures == (bm_job.zero ? '0 : bm_job.used));
        if (bm_job.zero) begin
          assert (!u_dec.u_bm.out_r.failed && !u_dec.u_bm.out_r.search
                  && !u_dec.u_bm.out_r.errata_search);
        end else begin
          assert (u_dec.u_bm.out_r.failed != u_dec.u_bm.out_r.search);
        end
        if (u_dec.u_bm.out_r.search) assert (u_dec.u_bm.out_r.degree <= DEGREE_W'(RS_T));
        if (u_dec.u_bm.out_r.errata_search) begin
          assert (u_dec.u_bm.out_r.erasures != '0);
          assert ({1'b0, u_dec.u_bm.out_r.errata_degree, 1'b0} <=
                  5'(limit_of(bm_job.length)) + 5'(u_dec.u_bm.out_r.erasures));
        end
      end

      // Stage 2
      if (chien_busy) begin
        assert (job.channel == chien_job.channel && job.half == chien_job.half
                && job.final_codeword == chien_job.final_codeword
                && job.length == chien_job.length);
        if (chien_job.zero) begin
          assert (!job.failed && !job.search && !job.errata_search);
        end else begin
          assert (job.failed != job.search);
        end
        if (job.search) assert (job.degree <= DEGREE_W'(RS_T));
        if (job.errata_search) begin
          assert (job.erasures != '0);
          assert ({1'b0, job.errata_degree, 1'b0} <=
                  5'(limit_of(job.length)) + 5'(job.erasures));
        end
      end
      if (u_dec.u_chien.eval_valid_r) begin
        assert (u_dec.u_chien.state_r inside {CHIEN_SEARCH, CHIEN_COLLECT});
        assert (u_dec.u_chien.base_r == 9'(u_dec.u_chien.eval_base_r) + 9'd4);
        assert (9'(u_dec.u_chien.eval_base_r) < 9'(job.length));
      end
      if (chien_busy) assert (u_dec.u_chien.base_r[1:0] == '0);
      if (u_dec.u_chien.state_r == CHIEN_SEARCH) assert (u_dec.u_chien.base_r < 9'(job.length));

      // Sweep: every root kept lies below the degree index swept so far, and
      // the stray note agrees with the positions while every root has a slot
      if (u_dec.u_chien.state_r == CHIEN_SEARCH && !u_dec.u_chien.eval_valid_r) begin
        assert (u_dec.u_chien.base_r == '0 && u_dec.u_chien.root_count_r == '0
                && u_dec.u_chien.errata_count_r == '0 && !u_dec.u_chien.stray_root_r);
      end
      if (chien_busy) begin
        for (int slot = 0; slot < ERASURE_MAX; slot++) begin
          if ((slot < RS_T && slot < int'(u_dec.u_chien.root_count_r))) begin
            assert (9'(u_dec.u_chien.root_position_r[slot]) < 9'(job.length)
                    && 9'(u_dec.u_chien.root_position_r[slot]) + swept >= 9'(job.length));
          end
          if (slot < int'(u_dec.u_chien.errata_count_r)) begin
            assert (9'(u_dec.u_chien.errata_position_r[slot]) < 9'(job.length)
                    && 9'(u_dec.u_chien.errata_position_r[slot]) + swept >= 9'(job.length));
          end
        end
        if (u_dec.u_chien.root_count_r <= 3'(RS_T) && u_dec.u_chien.errata_count_r <= 3'(ERASURE_MAX)) begin
          assert (u_dec.u_chien.stray_root_r == stray_root);
        end
      end

      // Forney: one inverse a cycle, the product of each slot one cycle later
      if (u_dec.u_chien.state_r == CHIEN_FORNEY) begin
        assert (u_dec.u_chien.forney_step_r <= forney_last);
        if (u_dec.u_chien.forney_step_r != '0) begin
          assert (u_dec.u_chien.inverse_r ==
                  INVERSE[selected_odd[u_dec.u_chien.forney_step_r-1'b1]]);
        end
      end
      for (int slot = 0; slot < ERASURE_MAX; slot++) begin
        if ((u_dec.u_chien.state_r == CHIEN_FORNEY && slot + 1 < int'(u_dec.u_chien.forney_step_r))
            || (u_dec.u_chien.state_r == CHIEN_OUTPUT && (job.search || job.errata_search)
                && slot < int'(forney_last))) begin
          assert (u_dec.u_chien.error_value_r[slot] == value_of[slot]);
        end
      end
    end
  end

  // Each row of the selection table, with erasure decoding on and off
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      cover (result_take && o_result.errata);
      cover (result_take && o_result.conflict);
      cover (result_take && !head_disabled && !o_result.failed && !o_result.errata
             && o_result.count != '0 && errata_ok_r);
      cover (result_take && head_disabled && !o_result.failed && o_result.count != '0);
    end
  end
`else
  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid |-> o_result.channel == head.channel && o_result.half == head.half
      && o_result.final_codeword == head.final_codeword)
  else $error("result of channel %0d half %0d does not answer the oldest job", o_result.channel,
              o_result.half);

  a_result_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid |-> o_result == expected_r)
  else $error("result differs from the selection table: %p, expected %p", o_result, expected_r);

  a_disabled_no_errata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && head_disabled |-> !o_result.errata && !o_result.conflict)
  else $error("errata or conflict reported for a job without erasures");

  a_disabled_errors_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && head_disabled |-> o_result == expected_errors_only_r)
  else $error("result of a job without erasures differs from the errors-only result: %p, expected %p",
              o_result, expected_errors_only_r);

  a_conflict_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && o_result.conflict |-> o_result.failed && o_result.count == '0)
  else $error("conflict delivered without the failed flag");

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid |-> o_result.count <= CORRECTION_COUNT_W'(ERASURE_MAX)
      && (o_result.errata || o_result.count <= CORRECTION_COUNT_W'(RS_T)))
  else $error("result with %0d corrections", o_result.count);

  a_errata_succeeded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && o_result.errata |-> errata_ok_r && !o_result.failed
      && o_result.count <= CORRECTION_COUNT_W'(limit_of(head.length)))
  else $error("errata correction reported without a successful errata locator or past 6 - M(n)");

  a_erasures_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chien_busy |-> job.erasures == (chien_job.zero ? '0 : chien_job.used)
      && job.erasures <= limit_of(chien_job.length))
  else $error("errata decode used %0d erasures, expected %0d", job.erasures, chien_job.used);

  a_errata_locator_checks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dec.u_bm.state_r == BM_FINISH && u_dec.u_bm.errata_success |->
      u_dec.u_bm.errata_erasures != '0
      && {1'b0, u_dec.u_bm.errata_degree, 1'b0} <=
         5'(limit_of(bm_job.length)) + 5'(u_dec.u_bm.errata_erasures)
      && errata_locator_degree == u_dec.u_bm.errata_degree)
  else $error("errata locator passed stage 1 without erasures, past 2L - f <= 6 - M(n) or of another degree");
`endif

endmodule
