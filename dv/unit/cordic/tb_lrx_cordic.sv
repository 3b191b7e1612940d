// Unit test of lrx_cordic against $atan2 and $sqrt, with random i_hold

module tb_lrx_cordic;

  localparam int IN_W = 18;
  localparam int ANGLE_W = 16;
  localparam int TAG_W = 8;
  localparam int MAG_W = IN_W + 1;

  // Documented behaviour: 16 iterations, 18 cycles
  localparam int ITERATIONS = 16;
  localparam int EXPECTED_LATENCY = 18;

  // Error bounds in output LSB
  localparam real ANGLE_BOUND = 2.0;
  localparam real MAGNITUDE_BOUND = 2.0;
  localparam real SMALL_ANGLE_SLOPE = 1.0;

  localparam int NUM_RANDOM = 400000;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam real PI = 3.14159265358979323846;
  localparam int FULL_SCALE = 2 ** (IN_W - 1);
  localparam real ANGLE_CHECK_MAGNITUDE = 2.0 ** (IN_W - 4);
  localparam int SPECIAL_VALUES[6] = '{1, 2, 3, 100, 16384, FULL_SCALE - 1};

  logic clk = 0;
  always #5 clk = ~clk;

  logic                      rst_n;
  logic                      hold;
  logic                      in_valid;
  logic signed [   IN_W-1:0] in_x;
  logic signed [   IN_W-1:0] in_y;
  logic        [  TAG_W-1:0] in_tag;
  logic                      out_valid;
  logic signed [ANGLE_W-1:0] out_angle;
  logic        [  MAG_W-1:0] out_magnitude;
  logic        [  TAG_W-1:0] out_tag;

  lrx_cordic #(
      .IN_W   (IN_W),
      .ANGLE_W(ANGLE_W),
      .TAG_W  (TAG_W)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_hold     (hold),
      .i_valid    (in_valid),
      .i_x        (in_x),
      .i_y        (in_y),
      .i_tag      (in_tag),
      .o_valid    (out_valid),
      .o_angle    (out_angle),
      .o_magnitude(out_magnitude),
      .o_tag      (out_tag)
  );

  typedef struct {
    int x;
    int y;
    logic [TAG_W-1:0] tag;
    longint accept_step;
  } request_t;

  request_t pending[$];
  int stimulus_x[$];
  int stimulus_y[$];
  longint step;
  int errors;
  int num_checked;
  int num_angle_checked;
  int num_held_outputs;
  real gain;
  real worst_angle;
  real worst_magnitude;
  real worst_small_angle;

  function automatic int clip(input real value);
    if (value > FULL_SCALE - 1) return FULL_SCALE - 1;
    if (value < -FULL_SCALE) return -FULL_SCALE;
    return $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
  endfunction

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  task automatic add_vector(input int x, input int y);
    stimulus_x.push_back(x);
    stimulus_y.push_back(y);
  endtask

  // Independent reference and bounds
  task automatic check_output(input request_t request);
    real radius;
    real angle_ref;
    real angle_error;
    real magnitude_error;
    radius = $sqrt(real'(request.x) * request.x + real'(request.y) * request.y);
    num_checked++;

    if (out_tag !== request.tag) begin
      errors++;
      if (errors < 20) $display("tag %h, expected %h", out_tag, request.tag);
    end
    if (step - request.accept_step != EXPECTED_LATENCY) begin
      errors++;
      if (errors < 20) begin
        $display("latency %0d, expected %0d", step - request.accept_step, EXPECTED_LATENCY);
      end
    end

    magnitude_error = real'(out_magnitude) - gain * radius;
    if (magnitude_error < 0.0) magnitude_error = -magnitude_error;
    if (magnitude_error > worst_magnitude) worst_magnitude = magnitude_error;
    if (magnitude_error > MAGNITUDE_BOUND) begin
      errors++;
      if (errors < 20) begin
        $display("(%0d, %0d): magnitude %0d, expected %f", request.x, request.y, out_magnitude,
                 gain * radius);
      end
    end

    // The angle of the zero vector is undefined
    if (radius > 0.0) begin
      angle_ref   = $atan2(real'(request.y), real'(request.x)) / (2.0 * PI) * (2.0 ** ANGLE_W);
      angle_error = real'(out_angle) - angle_ref;
      while (angle_error >= 2.0 ** (ANGLE_W - 1)) angle_error -= 2.0 ** ANGLE_W;
      while (angle_error < -(2.0 ** (ANGLE_W - 1))) angle_error += 2.0 ** ANGLE_W;
      if (angle_error < 0.0) angle_error = -angle_error;
      if (radius >= ANGLE_CHECK_MAGNITUDE) begin
        num_angle_checked++;
        if (angle_error > worst_angle) worst_angle = angle_error;
        if (angle_error > ANGLE_BOUND) begin
          errors++;
          if (errors < 20) begin
            $display("(%0d, %0d): angle %0d, expected %f", request.x, request.y, out_angle,
                     angle_ref);
          end
        end
      end else begin
        // Small vectors: the bound grows with the input quantization
        automatic
        real
        bound = ANGLE_BOUND + SMALL_ANGLE_SLOPE * (2.0 ** ANGLE_W) / (2.0 * PI * radius);
        if (angle_error / bound > worst_small_angle) worst_small_angle = angle_error / bound;
        if (angle_error > bound) begin
          errors++;
          if (errors < 20) begin
            $display("(%0d, %0d): small-vector angle %0d, expected %f", request.x, request.y,
                     out_angle, angle_ref);
          end
        end
      end
    end
  endtask

  initial begin
    int cycles;
    int next_stimulus;
    int hold_percent;
    logic [TAG_W-1:0] tag;

    gain = 1.0;
    for (int i = 0; i < ITERATIONS; i++) gain *= $sqrt(1.0 + 2.0 ** (-2 * i));

    errors = 0;
    num_checked = 0;
    num_angle_checked = 0;
    num_held_outputs = 0;
    worst_angle = 0.0;
    worst_magnitude = 0.0;
    worst_small_angle = 0.0;
    step = 0;

    if (dut.LATENCY != EXPECTED_LATENCY) begin
      errors++;
      $display("LATENCY %0d, documented %0d", dut.LATENCY, EXPECTED_LATENCY);
    end

    // Axes, corners and near-zero vectors
    add_vector(0, 0);
    foreach (SPECIAL_VALUES[index]) begin
      automatic int value = SPECIAL_VALUES[index];
      add_vector(value, 0);
      add_vector(-value, 0);
      add_vector(0, value);
      add_vector(0, -value);
      add_vector(value, value);
      add_vector(-value, value);
      add_vector(value, -value);
      add_vector(-value, -value);
    end
    add_vector(-FULL_SCALE, 0);
    add_vector(0, -FULL_SCALE);
    add_vector(-FULL_SCALE, -FULL_SCALE);
    add_vector(-FULL_SCALE, FULL_SCALE - 1);
    add_vector(FULL_SCALE - 1, -FULL_SCALE);
    add_vector(FULL_SCALE - 1, FULL_SCALE - 1);
    add_vector(-FULL_SCALE, 1);
    add_vector(-FULL_SCALE, -1);
    add_vector(1, -FULL_SCALE);
    add_vector(-1, FULL_SCALE - 1);

    // Every quadrant around the circle at the angle-check threshold and full scale
    for (int point = 0; point < 4096; point++) begin
      automatic real theta = 2.0 * PI * (point + 0.5) / 4096.0;
      add_vector(clip(ANGLE_CHECK_MAGNITUDE * $cos(theta)), clip(ANGLE_CHECK_MAGNITUDE * $sin(theta)
                 ));
      add_vector(clip(FULL_SCALE * $cos(theta)), clip(FULL_SCALE * $sin(theta)));
    end

    // Random angle with log-uniform magnitude, random box, near-axis vectors
    for (int index = 0; index < NUM_RANDOM; index++) begin
      automatic real theta = 2.0 * PI * uniform();
      automatic real radius = 2.0 ** (-1.0 + (IN_W + 0.5) * uniform());
      case (index % 4)
        0, 1: add_vector(clip(radius * $cos(theta)), clip(radius * $sin(theta)));
        2:
        add_vector($urandom_range(0, 2 * FULL_SCALE - 1) - FULL_SCALE, $urandom_range(
                   0, 2 * FULL_SCALE - 1) - FULL_SCALE);
        default: begin
          automatic int near_zero = $urandom_range(0, 8) - 4;
          automatic int coordinate = $urandom_range(0, 2 * FULL_SCALE - 1) - FULL_SCALE;
          if ($urandom_range(0, 1) == 1) add_vector(coordinate, near_zero);
          else add_vector(near_zero, coordinate);
        end
      endcase
    end

    // Reset
    rst_n = 0;
    hold = 0;
    in_valid = 0;
    in_x = '0;
    in_y = '0;
    in_tag = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    // Drive and check at the falling edge, hold varies in bursts
    cycles = 0;
    next_stimulus = 0;
    tag = '0;
    hold_percent = 0;
    while ((next_stimulus < stimulus_x.size() || pending.size() != 0) && cycles < WATCHDOG_CYCLES) begin
      if (cycles % 1000 == 0) hold_percent = (cycles / 1000) % 4 * 20;
      hold = $urandom_range(0, 99) < hold_percent;
      in_valid = next_stimulus < stimulus_x.size() && $urandom_range(0, 99) < 85;
      in_x = in_valid ? IN_W'(stimulus_x[next_stimulus]) : IN_W'($urandom);
      in_y = in_valid ? IN_W'(stimulus_y[next_stimulus]) : IN_W'($urandom);
      in_tag = tag;

      // Output taken in a cycle with hold low
      if (out_valid && hold) num_held_outputs++;
      if (out_valid && !hold) begin
        if (pending.size() == 0) begin
          errors++;
          if (errors < 20) $display("output with no request pending");
        end else begin
          check_output(pending.pop_front());
        end
      end

      // Input taken in a cycle with hold low
      if (in_valid && !hold) begin
        automatic request_t request;
        request.x = stimulus_x[next_stimulus];
        request.y = stimulus_y[next_stimulus];
        request.tag = tag;
        request.accept_step = step;
        pending.push_back(request);
        next_stimulus++;
        tag++;
      end

      @(posedge clk);
      if (!hold) step++;
      @(negedge clk);
      cycles++;
    end

    $display(
        "cordic: %0d outputs, %0d angle-checked, worst angle error %f LSB, worst magnitude error %f LSB",
        num_checked, num_angle_checked, worst_angle, worst_magnitude);
    $display("cordic: worst small-vector angle error %f of its bound, %0d held outputs",
             worst_small_angle, num_held_outputs);
    if (cycles >= WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1);
    end else if (errors != 0 || num_checked != stimulus_x.size() || num_held_outputs == 0) begin
      $display("FAIL: %0d errors, %0d of %0d outputs checked", errors, num_checked,
               stimulus_x.size());
      $fatal(1);
    end else begin
      $display("PASS");
      $finish;
    end
  end

endmodule
