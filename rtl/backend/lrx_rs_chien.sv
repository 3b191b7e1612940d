// Second stage of the RS decoder: one Chien sweep over the shortened length
// evaluates the errors-only and the errata locators at four degree indices a
// cycle and keeps the roots of both. The sweep also notes an errors-only root
// that is not an errata root. After the sweep the selection picks one of the
// two decodes, and Forney's formula runs on its roots only. The result waits
// in the output register until the payload unit takes it.

module lrx_rs_chien
  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  rs_locator_t i_locator,
    output logic        o_ready,
    output logic        o_result_valid,
    output rs_result_t  o_result,
    input  logic        i_result_ready
);

  localparam int LANES = 4;
  localparam int INDEX_W = CW_LENGTH_W + 1;
  localparam int COUNT_W = 3;
  localparam int FORNEY_W = 3;
  localparam int FORNEY_SLOTS = 1 << FORNEY_W;
  localparam gf_table_t GF_INVERSE = gf_inverse_table();

  typedef enum logic [2:0] {
    CHIEN_IDLE,
    CHIEN_SEARCH,
    CHIEN_COLLECT,
    CHIEN_FORNEY,
    CHIEN_OUTPUT
  } chien_state_e;

  // Lane and step constants
  function automatic gf_t lane_factor(int term, int lane);
    return gf_alpha_power(-term * lane);
  endfunction

  function automatic gf_t step_factor(int term);
    return gf_alpha_power(-term * LANES);
  endfunction

  chien_state_e                                        state_r;
  chien_state_e                                        state_nxt;
  rs_locator_t                                         job_r;
  rs_locator_t                                         job_nxt;
  logic         [               INDEX_W-1:0]           base_r;
  logic         [               INDEX_W-1:0]           base_nxt;
  logic         [         LOCATOR_TERMS-1:0][GF_W-1:0] locator_r;
  logic         [         LOCATOR_TERMS-1:0][GF_W-1:0] locator_nxt;
  logic         [                  RS_T-1:0][GF_W-1:0] evaluator_r;
  logic         [                  RS_T-1:0][GF_W-1:0] evaluator_nxt;
  logic         [          ERRATA_TERMS-1:0][GF_W-1:0] errata_locator_r;
  logic         [          ERRATA_TERMS-1:0][GF_W-1:0] errata_locator_nxt;
  logic         [ERRATA_EVALUATOR_TERMS-1:0][GF_W-1:0] errata_evaluator_r;
  logic         [ERRATA_EVALUATOR_TERMS-1:0][GF_W-1:0] errata_evaluator_nxt;

  // Evaluation pipeline
  logic                                                eval_valid_r;
  logic         [                 LANES-1:0]           eval_hit_r;
  logic         [                 LANES-1:0][GF_W-1:0] eval_odd_r;
  logic         [                 LANES-1:0][GF_W-1:0] eval_value_r;
  logic         [                 LANES-1:0]           eval_errata_hit_r;
  logic         [                 LANES-1:0][GF_W-1:0] eval_errata_odd_r;
  logic         [                 LANES-1:0][GF_W-1:0] eval_errata_value_r;
  logic         [           CW_LENGTH_W-1:0]           eval_base_r;
  logic         [                 LANES-1:0]           lane_hit;
  logic         [                 LANES-1:0][GF_W-1:0] lane_odd;
  logic         [                 LANES-1:0][GF_W-1:0] lane_value;
  logic         [                 LANES-1:0]           lane_errata_hit;
  logic         [                 LANES-1:0][GF_W-1:0] lane_errata_odd;
  logic         [                 LANES-1:0][GF_W-1:0] lane_errata_value;

  // Errors-only root slots
  logic         [               COUNT_W-1:0]           root_count_r;
  logic         [               COUNT_W-1:0]           root_count_nxt;
  logic         [                  RS_T-1:0][GF_W-1:0] root_position_r;
  logic         [                  RS_T-1:0][GF_W-1:0] root_position_nxt;
  logic         [                  RS_T-1:0][GF_W-1:0] root_odd_r;
  logic         [                  RS_T-1:0][GF_W-1:0] root_odd_nxt;
  logic         [                  RS_T-1:0][GF_W-1:0] root_value_r;
  logic         [                  RS_T-1:0][GF_W-1:0] root_value_nxt;

  // Errata root slots
  logic         [               COUNT_W-1:0]           errata_count_r;
  logic         [               COUNT_W-1:0]           errata_count_nxt;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] errata_position_r;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] errata_position_nxt;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] errata_odd_r;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] errata_odd_nxt;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] errata_value_r;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] errata_value_nxt;
  logic                                                stray_root_r;
  logic                                                stray_root_nxt;

  // Selection
  logic                                                errors_ok;
  logic                                                errata_ok;
  logic                                                conflict;
  logic                                                select_errata;

  // Forney
  logic         [              FORNEY_W-1:0]           forney_step_r;
  logic         [              FORNEY_W-1:0]           forney_step_nxt;
  logic         [              FORNEY_W-1:0]           forney_last;
  gf_t                                                 inverse_r;
  gf_t                                                 inverse_nxt;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] error_value_r;
  logic         [           ERASURE_MAX-1:0][GF_W-1:0] error_value_nxt;

  // Output register
  logic                                                out_valid_r;
  logic                                                out_valid_nxt;
  rs_result_t                                          out_r;
  rs_result_t                                          out_nxt;

  logic                                                take;
  logic                                                out_free;
  logic                                                search_last;
  logic                                                select_now;

  assign o_ready = (state_r == CHIEN_IDLE);
  assign take = i_valid && o_ready;
  assign out_free = !out_valid_r || i_result_ready;
  assign search_last = (base_r + INDEX_W'(LANES)) >= INDEX_W'(job_r.length);
  assign select_now = (state_r == CHIEN_OUTPUT) && out_free;
  assign o_result_valid = out_valid_r;
  assign o_result = out_r;

  // Four lanes of the search, both locators
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic in_range;
      gf_t sum;
      gf_t [LOCATOR_TERMS-1:0] term_value;
      gf_t [ERRATA_TERMS-1:0] errata_term;
      in_range = (base_r + INDEX_W'(lane)) < INDEX_W'(job_r.length);

      term_value[0] = locator_r[0];
      for (int term = 1; term < LOCATOR_TERMS; term++) begin
        term_value[term] = gf_mul(locator_r[term], lane_factor(term, lane));
      end
      sum = term_value[0] ^ term_value[1] ^ term_value[2] ^ term_value[3];
      lane_hit[lane] = job_r.search && (sum == '0) && in_range;
      lane_odd[lane] = term_value[1] ^ term_value[3];
      lane_value[lane] = evaluator_r[0] ^ gf_mul(evaluator_r[1], lane_factor(1, lane)) ^
          gf_mul(evaluator_r[2], lane_factor(2, lane));

      errata_term[0] = errata_locator_r[0];
      for (int term = 1; term < ERRATA_TERMS; term++) begin
        errata_term[term] = gf_mul(errata_locator_r[term], lane_factor(term, lane));
      end
      sum = '0;
      for (int term = 0; term < ERRATA_TERMS; term++) begin
        sum = sum ^ errata_term[term];
      end
      lane_errata_hit[lane]   = job_r.errata_search && (sum == '0) && in_range;
      lane_errata_odd[lane]   = errata_term[1] ^ errata_term[3] ^ errata_term[5];
      lane_errata_value[lane] = errata_evaluator_r[0];
      for (int term = 1; term < ERRATA_EVALUATOR_TERMS; term++) begin
        lane_errata_value[lane] = lane_errata_value[lane] ^
            gf_mul(errata_evaluator_r[term], lane_factor(term, lane));
      end
    end
  end

  // Root collection
  always_comb begin
    logic [COUNT_W-1:0] slot;
    logic [COUNT_W-1:0] errata_slot;
    logic [GF_W-1:0] position;
    root_count_nxt = root_count_r;
    root_position_nxt = root_position_r;
    root_odd_nxt = root_odd_r;
    root_value_nxt = root_value_r;
    errata_count_nxt = errata_count_r;
    errata_position_nxt = errata_position_r;
    errata_odd_nxt = errata_odd_r;
    errata_value_nxt = errata_value_r;
    stray_root_nxt = stray_root_r;
    slot = root_count_r;
    errata_slot = errata_count_r;
    position = '0;
    if (take) begin
      root_count_nxt = '0;
      root_position_nxt = '0;
      root_odd_nxt = '0;
      root_value_nxt = '0;
      errata_count_nxt = '0;
      errata_position_nxt = '0;
      errata_odd_nxt = '0;
      errata_value_nxt = '0;
      stray_root_nxt = 1'b0;
    end else if (eval_valid_r) begin
      slot = root_count_r;
      errata_slot = errata_count_r;
      for (int lane = 0; lane < LANES; lane++) begin
        position = GF_W'(job_r.length - CW_LENGTH_W'(1) - eval_base_r - CW_LENGTH_W'(lane));
        if (eval_hit_r[lane]) begin
          for (int index = 0; index < RS_T; index++) begin
            if (slot == COUNT_W'(index)) begin
              root_position_nxt[index] = position;
              root_odd_nxt[index] = eval_odd_r[lane];
              root_value_nxt[index] = eval_value_r[lane];
            end
          end
          if (slot != '1) begin
            slot = slot + 1'b1;
          end
        end
        if (eval_errata_hit_r[lane]) begin
          for (int index = 0; index < ERASURE_MAX; index++) begin
            if (errata_slot == COUNT_W'(index)) begin
              errata_position_nxt[index] = position;
              errata_odd_nxt[index] = eval_errata_odd_r[lane];
              errata_value_nxt[index] = eval_errata_value_r[lane];
            end
          end
          if (errata_slot != '1) begin
            errata_slot = errata_slot + 1'b1;
          end
        end
      end
      root_count_nxt   = slot;
      errata_count_nxt = errata_slot;
      stray_root_nxt   = stray_root_r || |(eval_hit_r & ~eval_errata_hit_r);
    end
  end

  // Selection, from the root counts once the sweep has been collected
  always_comb begin
    errors_ok = job_r.search && (root_count_r == COUNT_W'(job_r.degree));
    errata_ok = job_r.errata_search && (errata_count_r == COUNT_W'(job_r.errata_degree));
    conflict = errors_ok && errata_ok && stray_root_r;
    select_errata = !errors_ok && errata_ok;
    forney_last = select_errata ? FORNEY_W'(ERASURE_MAX) : FORNEY_W'(RS_T);
  end

  // Next state
  always_comb begin
    // Roots padded to the range of the Forney step, so no index passes the end
    logic [FORNEY_SLOTS-1:0][GF_W-1:0] forney_odd;
    logic [FORNEY_SLOTS-1:0][GF_W-1:0] forney_value;
    forney_odd   = '0;
    forney_value = '0;
    if (select_errata) begin
      forney_odd[ERASURE_MAX-1:0]   = errata_odd_r;
      forney_value[ERASURE_MAX-1:0] = errata_value_r;
    end else begin
      forney_odd[RS_T-1:0]   = root_odd_r;
      forney_value[RS_T-1:0] = root_value_r;
    end
    state_nxt = state_r;
    job_nxt = job_r;
    base_nxt = base_r;
    locator_nxt = locator_r;
    evaluator_nxt = evaluator_r;
    errata_locator_nxt = errata_locator_r;
    errata_evaluator_nxt = errata_evaluator_r;
    forney_step_nxt = forney_step_r;
    inverse_nxt = inverse_r;
    error_value_nxt = error_value_r;
    out_valid_nxt = out_valid_r && !i_result_ready;
    out_nxt = out_r;

    case (state_r)
      CHIEN_IDLE: begin
        if (take) begin
          job_nxt = i_locator;
          base_nxt = '0;
          locator_nxt = i_locator.locator;
          evaluator_nxt = i_locator.evaluator;
          errata_locator_nxt = i_locator.errata_locator;
          errata_evaluator_nxt = i_locator.errata_evaluator;
          error_value_nxt = '0;
          state_nxt = (i_locator.search || i_locator.errata_search) ? CHIEN_SEARCH : CHIEN_OUTPUT;
        end
      end

      CHIEN_SEARCH: begin
        for (int term = 1; term < LOCATOR_TERMS; term++) begin
          locator_nxt[term] = gf_mul(locator_r[term], step_factor(term));
        end
        for (int term = 1; term < RS_T; term++) begin
          evaluator_nxt[term] = gf_mul(evaluator_r[term], step_factor(term));
        end
        for (int term = 1; term < ERRATA_TERMS; term++) begin
          errata_locator_nxt[term] = gf_mul(errata_locator_r[term], step_factor(term));
        end
        for (int term = 1; term < ERRATA_EVALUATOR_TERMS; term++) begin
          errata_evaluator_nxt[term] = gf_mul(errata_evaluator_r[term], step_factor(term));
        end
        base_nxt = base_r + INDEX_W'(LANES);
        if (search_last) begin
          state_nxt = CHIEN_COLLECT;
        end
      end

      CHIEN_COLLECT: begin
        forney_step_nxt = '0;
        state_nxt = CHIEN_FORNEY;
      end

      // One inverse a cycle, each product one cycle later. Three steps and a
      // product for the errors-only roots, five and a product for the errata.
      CHIEN_FORNEY: begin
        if (forney_step_r < forney_last) begin
          inverse_nxt = GF_INVERSE[forney_odd[forney_step_r]];
        end
        if (forney_step_r != '0) begin
          error_value_nxt[forney_step_r-1'b1] = gf_mul(forney_value[forney_step_r-1'b1], inverse_r);
        end
        forney_step_nxt = forney_step_r + 1'b1;
        if (forney_step_r == forney_last) begin
          state_nxt = CHIEN_OUTPUT;
        end
      end

      CHIEN_OUTPUT: begin
        if (out_free) begin
          out_valid_nxt = 1'b1;
          out_nxt = '0;
          out_nxt.channel = job_r.channel;
          out_nxt.half = job_r.half;
          out_nxt.final_codeword = job_r.final_codeword;
          // A job of all-zero syndromes is neither failed nor searched and stays good
          if (job_r.failed || job_r.search) begin
            if (errors_ok && !conflict) begin
              out_nxt.count = CORRECTION_COUNT_W'(job_r.degree);
              for (int index = 0; index < RS_T; index++) begin
                if (index < int'(job_r.degree)) begin
                  out_nxt.position[index] = root_position_r[index];
                  out_nxt.value[index] = error_value_r[index];
                end
              end
            end else if (select_errata) begin
              out_nxt.errata = 1'b1;
              out_nxt.count  = CORRECTION_COUNT_W'(job_r.errata_degree);
              for (int index = 0; index < ERASURE_MAX; index++) begin
                if (index < int'(job_r.errata_degree)) begin
                  out_nxt.position[index] = errata_position_r[index];
                  out_nxt.value[index] = error_value_r[index];
                end
              end
            end else begin
              out_nxt.failed   = 1'b1;
              out_nxt.conflict = conflict;
            end
          end
          state_nxt = CHIEN_IDLE;
        end
      end

      default: begin
        state_nxt = CHIEN_IDLE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHIEN_IDLE;
      eval_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
      forney_step_r <= '0;
      root_count_r <= '0;
      errata_count_r <= '0;
      stray_root_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      eval_valid_r <= (state_r == CHIEN_SEARCH);
      out_valid_r <= out_valid_nxt;
      forney_step_r <= forney_step_nxt;
      root_count_r <= root_count_nxt;
      errata_count_r <= errata_count_nxt;
      stray_root_r <= stray_root_nxt;
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    job_r <= job_nxt;
    base_r <= base_nxt;
    locator_r <= locator_nxt;
    evaluator_r <= evaluator_nxt;
    errata_locator_r <= errata_locator_nxt;
    errata_evaluator_r <= errata_evaluator_nxt;
    eval_hit_r <= lane_hit;
    eval_odd_r <= lane_odd;
    eval_value_r <= lane_value;
    eval_errata_hit_r <= lane_errata_hit;
    eval_errata_odd_r <= lane_errata_odd;
    eval_errata_value_r <= lane_errata_value;
    eval_base_r <= base_r[CW_LENGTH_W-1:0];
    root_position_r <= root_position_nxt;
    root_odd_r <= root_odd_nxt;
    root_value_r <= root_value_nxt;
    errata_position_r <= errata_position_nxt;
    errata_odd_r <= errata_odd_nxt;
    errata_value_r <= errata_value_nxt;
    inverse_r <= inverse_nxt;
    error_value_r <= error_value_nxt;
    out_r <= out_nxt;
  end

`ifndef SYNTHESIS
  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  a_failed_no_corrections :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && o_result.failed |-> o_result.count == '0);

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid |-> o_result.count <= CORRECTION_COUNT_W'(ERASURE_MAX));

  a_errors_only_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !o_result.errata |-> o_result.count <= CORRECTION_COUNT_W'(RS_T));

  a_conflict_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && o_result.conflict |-> o_result.failed && o_result.count == '0);

  a_errata_or_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid |-> !(o_result.errata && o_result.conflict));

  a_errata_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_now && (select_errata || conflict) |-> job_r.erasure_enable);

  a_errata_erasures :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      select_now |-> job_r.erasures <= erasure_limit(
      job_r.length
  ));

  a_search_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && (i_locator.search || i_locator.errata_search) |->
      i_locator.length > CW_LENGTH_W'(RS_PARITY));

  a_roots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) root_count_r <= COUNT_W'(RS_T));

  a_errata_roots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) errata_count_r <= COUNT_W'(ERASURE_MAX));

  a_no_take_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != CHIEN_IDLE |-> !o_ready);

  // Cover points
  cover_errata_selected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && i_result_ready && o_result.errata);

  cover_conflict :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && i_result_ready && o_result.conflict);

  cover_errata_band_m1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    select_now && job_r.erasures != '0 && check_syndromes(
      job_r.length
  ) == CHECK_W'(1));

  cover_errata_band_m2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    select_now && job_r.erasures != '0 && check_syndromes(
      job_r.length
  ) == CHECK_W'(2));

  cover_errata_band_m3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    select_now && job_r.erasures != '0 && check_syndromes(
      job_r.length
  ) == CHECK_W'(3));
`endif

endmodule
