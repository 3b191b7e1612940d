// Random driver for the RS decoder's selection properties in simulation.
// Jobs carry the syndromes of real error patterns, so both decodes and the
// sweep run on real locators.
module tb_lrx_rs_selection_formal;

  import lrx_pkg::*;
  import lrx_rs_decoder_pkg::*;

  localparam int CYCLES = 300000;
  localparam int MIN_ERRATA = 1000;
  localparam int MIN_CONFLICT = 1000;
  localparam int MIN_NESTED = 1000;
  localparam int MIN_DISABLED_CORRECTED = 1000;
  localparam int MIN_DISABLED_WITH_CANDIDATES = 1000;
  localparam gf_table_t INVERSE = gf_inverse_table();

  typedef enum int {
    JOB_DISABLED,
    JOB_ERRATA,
    JOB_CONFLICT,
    JOB_NESTED,
    JOB_RANDOM
  } job_kind_e;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       job_valid;
  rs_job_t    job;
  logic       job_ready;
  logic       result_valid;
  rs_result_t result;
  logic       result_ready;

  int         errata_results;
  int         conflict_results;
  int         nested_results;
  int         disabled_corrected;
  int         disabled_with_candidates;
  int         jobs_taken;
  logic       taken;

  lrx_rs_selection_formal u_props (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_job_valid   (job_valid),
      .i_job         (job),
      .o_job_ready   (job_ready),
      .o_result_valid(result_valid),
      .o_result      (result),
      .i_result_ready(result_ready)
  );

  always #1 clk = ~clk;

  // Results by row of the selection table
  always @(posedge clk) begin
    taken <= job_valid && job_ready;
    if (rst_n && result_valid && result_ready) begin
      if (result.errata) errata_results <= errata_results + 1;
      if (result.conflict) conflict_results <= conflict_results + 1;
      if (!u_props.head_disabled && !result.failed && !result.errata && result.count != '0
          && u_props.errata_ok_r) begin
        nested_results <= nested_results + 1;
      end
      if (u_props.head_disabled && !result.failed && result.count != '0) begin
        disabled_corrected <= disabled_corrected + 1;
      end
    end
    if (rst_n && job_valid && job_ready) begin
      jobs_taken <= jobs_taken + 1;
      if (u_props.flight_in.used == '0 && !u_props.flight_in.zero
          && (job.erasure_enable || job.erasure_count != '0)) begin
        disabled_with_candidates <= disabled_with_candidates + 1;
      end
    end
  end

  // Distinct byte indices, drawn from 0 to length - 1
  function automatic void draw_positions(int length, int count, ref int positions[8]);
    for (int index = 0; index < count; index++) begin
      logic fresh;
      do begin
        positions[index] = $urandom % length;
        fresh = 1'b1;
        for (int other = 0; other < index; other++) begin
          if (positions[other] == positions[index]) fresh = 1'b0;
        end
      end while (!fresh);
    end
  endfunction

  function automatic gf_t locator_of(int length, int position);
    return gf_alpha_power(length - 1 - position);
  endfunction

  // Syndromes of an error pattern, S_j = sum of e * X**j
  function automatic logic [RS_PARITY-1:0][GF_W-1:0] syndromes_of(int length, int count,
                                                                   int positions[8],
                                                                   gf_t values[8]);
    logic [RS_PARITY-1:0][GF_W-1:0] syndrome;
    syndrome = '0;
    for (int error = 0; error < count; error++) begin
      gf_t power;
      power = values[error];
      for (int j = 0; j < RS_PARITY; j++) begin
        syndrome[j] = syndrome[j] ^ power;
        power = gf_mul(power, locator_of(length, positions[error]));
      end
    end
    return syndrome;
  endfunction

  function automatic gf_t nonzero_byte();
    return gf_t'(1 + $urandom % GF_ORDER);
  endfunction

  function automatic int limit_of(int length);
    return int'(erasure_limit(CW_LENGTH_W'(length)));
  endfunction

  function automatic rs_job_t next_job();
    rs_job_t   next;
    job_kind_e kind;
    int        length;
    int        errors;
    int        erased;
    int        positions[8];
    gf_t       values[8];
    int        roll;

    next = '0;
    next.channel = chan_t'($urandom);
    next.half = 1'($urandom);
    next.final_codeword = 1'($urandom);
    roll = $urandom % 100;
    kind = roll < 25 ? JOB_DISABLED : roll < 45 ? JOB_ERRATA : roll < 65 ? JOB_CONFLICT :
        roll < 85 ? JOB_NESTED : JOB_RANDOM;
    // Mostly short codewords, so that many jobs pass, and now and then a long one
    length = ($urandom % 8 == 0) ? 7 + $urandom % 249 : 13 + $urandom % 80;
    if (kind == JOB_ERRATA && length < 75 && $urandom % 2 == 0) length = 75 + $urandom % 181;
    for (int index = 0; index < 8; index++) values[index] = nonzero_byte();

    case (kind)
      // No candidates used: enable off with any list, or enable on and an empty list
      JOB_DISABLED: begin
        errors = $urandom % 5;
        erased = $urandom % (ERASURE_MAX + 1);
        draw_positions(length, (errors > erased) ? errors : erased, positions);
        next.syndrome = syndromes_of(length, errors, positions, values);
        next.erasure_enable = ($urandom % 3 == 0);
        next.erasure_count = next.erasure_enable ? '0 : erasure_count_t'(erased);
        if ($urandom % 2 == 0) begin
          for (int index = 0; index < ERASURE_MAX; index++) begin
            if (index < erased) next.erasure_position[index] = GF_W'(positions[index]);
          end
        end else begin
          draw_positions(length, erased, positions);
          for (int index = 0; index < ERASURE_MAX; index++) begin
            if (index < erased) next.erasure_position[index] = GF_W'(positions[index]);
          end
        end
      end

      // Four or five errors, all erased, which the errors-only decode cannot correct
      JOB_ERRATA: begin
        errors = (limit_of(length) >= 5 && $urandom % 2 == 0) ? 5 : 4;
        if (errors > limit_of(length)) errors = limit_of(length);
        draw_positions(length, errors, positions);
        next.syndrome = syndromes_of(length, errors, positions, values);
        next.erasure_enable = 1'b1;
        next.erasure_count = erasure_count_t'(errors);
        for (int index = 0; index < errors; index++) begin
          next.erasure_position[index] = GF_W'(positions[index]);
        end
      end

      // A codeword of weight 7 split into four erased errors and three others,
      // so both decodes succeed with root sets that do not nest
      JOB_CONFLICT: begin
        gf_t weight[7];
        if (length < 13) length = 13 + $urandom % 80;
        draw_positions(length, 7, positions);
        for (int point = 0; point < 7; point++) begin
          gf_t product;
          product = 8'd1;
          for (int other = 0; other < 7; other++) begin
            if (other != point) begin
              product = gf_mul(product, locator_of(length, positions[point]) ^
                                        locator_of(length, positions[other]));
            end
          end
          weight[point] = INVERSE[product];
        end
        for (int point = 0; point < 4; point++) values[point] = weight[point];
        next.syndrome = syndromes_of(length, 4, positions, values);
        next.erasure_enable = 1'b1;
        next.erasure_count = erasure_count_t'(4);
        for (int index = 0; index < 4; index++) begin
          next.erasure_position[index] = GF_W'(positions[index]);
        end
      end

      // Up to three errors, all among the candidates, and some correct bytes erased
      JOB_NESTED: begin
        errors = 1 + $urandom % 3;
        erased = errors + $urandom % 3;
        if (erased > ERASURE_MAX) erased = ERASURE_MAX;
        draw_positions(length, erased, positions);
        next.syndrome = syndromes_of(length, errors, positions, values);
        next.erasure_enable = 1'b1;
        next.erasure_count = erasure_count_t'(erased);
        for (int index = 0; index < erased; index++) begin
          next.erasure_position[erased-1-index] = GF_W'(positions[index]);
        end
      end

      default: begin
        for (int j = 0; j < RS_PARITY; j++) next.syndrome[j] = gf_t'($urandom);
        if ($urandom % 4 == 0) next.syndrome = '0;
        erased = $urandom % (ERASURE_MAX + 1);
        draw_positions(length, erased, positions);
        next.erasure_enable = 1'($urandom);
        next.erasure_count = erasure_count_t'(erased);
        for (int index = 0; index < erased; index++) begin
          next.erasure_position[index] = GF_W'(positions[index]);
        end
      end
    endcase
    next.length = GF_W'(length);
    return next;
  endfunction

  initial begin
    errata_results = 0;
    conflict_results = 0;
    nested_results = 0;
    disabled_corrected = 0;
    disabled_with_candidates = 0;
    jobs_taken = 0;
    result_ready = 1'b1;
    // The errata unit does not reset its register length, and its assertion
    // a_length_bounded reads it from the first cycle out of reset, so in four
    // states it fails on x until the first job starts. We offer a job during
    // reset, which the unit latches without running it.
    job = '0;
    job.length = 8'd7;
    job.syndrome[0] = 8'd1;
    job_valid = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    job_valid = 1'b0;
    @(posedge clk);
    // Reset is released at a falling edge, away from the sampling edge
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // A job offered stays until it is taken, as from the job queue
      if (!job_valid || taken) begin
        job_valid = ($urandom % 8) != 0;
        if (job_valid) job = next_job();
      end
      result_ready = ($urandom % 4) != 0;
      if (cycle % 10000 >= 9900) result_ready = 1'b0;
      rst_n = (cycle != CYCLES / 2);
      if (!rst_n) job_valid = 1'b0;
    end
    $display("%0d jobs: %0d errata corrections, %0d conflicts, %0d errors-only with nested roots,",
             jobs_taken, errata_results, conflict_results, nested_results);
    $display("%0d corrected without erasures, %0d decoded with candidates but none used",
             disabled_corrected, disabled_with_candidates);
    if (errata_results < MIN_ERRATA || conflict_results < MIN_CONFLICT
        || nested_results < MIN_NESTED || disabled_corrected < MIN_DISABLED_CORRECTED
        || disabled_with_candidates < MIN_DISABLED_WITH_CANDIDATES) begin
      $display("FAIL: a row of the selection table was reached too rarely");
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
