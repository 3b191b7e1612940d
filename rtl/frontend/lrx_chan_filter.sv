// Channel FIR with decimation by 4 and block normalization for sixteen channels.
// The CIC burst of each decimation word is captured per channel and then
// processed channel by channel in increasing order. Both antennas' histories
// share one RAM word, and two complex MACs run in lockstep on one coefficient
// read. Every fourth burst the 96-tap FIR runs and each antenna's output passes
// a 16-period delay line in the same RAM, leaving scaled by the exponent of
// that antenna's own block.

module lrx_chan_filter
  import lrx_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [NUM_LANES-1:0] i_valid,
    input  chan_t                       i_channel  [NUM_LANES],
    input  logic        [NUM_LANES-1:0] i_restart,
    input  logic signed [CIC_OUT_W-1:0] i_i        [NUM_LANES][NUM_ANTENNAS],
    input  logic signed [CIC_OUT_W-1:0] i_q        [NUM_LANES][NUM_ANTENNAS],
    input  logic                        i_burst_end,
    output logic                        o_valid,
    output cf_sample_t                  o_sample
);

  localparam int NUM_PARTS = 2 * NUM_ANTENNAS;
  localparam int WORD_W = NUM_PARTS * CIC_OUT_W;
  localparam int CHANNEL_WORDS = 128;
  localparam int OFFSET_W = $clog2(CHANNEL_WORDS);
  localparam int RAM_DEPTH = NUM_CHANNELS * CHANNEL_WORDS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int DELAY_BASE = CF_TAPS;
  localparam int BLOCK_W = $clog2(CF_BLOCK);
  localparam int TAP_W = $clog2(CF_TAPS);
  localparam int FILL_W = $clog2(CF_TAPS + 1);
  localparam int DFILL_W = $clog2(CF_BLOCK + 1);
  localparam int BURST_PHASE_W = $clog2(CF_DECIM);
  localparam int PRODUCT_W = CIC_OUT_W + CF_COEF_W;
  localparam int ACC_W = PRODUCT_W + $clog2(CF_TAPS);
  localparam int CF_SHIFT = 20;
  localparam int MAX_EXP = 2 ** EXP_W - 1;
  localparam int NORM_W = CIC_OUT_W + 1;

  // Coefficients padded to a power of two, so no tap index can pass the end
  typedef logic signed [CF_COEF_W-1:0] coef_rom_t[2**TAP_W];

  function automatic coef_rom_t pad_coefficients();
    coef_rom_t rom;
    for (int tap = 0; tap < 2 ** TAP_W; tap++) begin
      rom[tap] = '0;
      if (tap < CF_TAPS) begin
        rom[tap] = lrx_tables_pkg::CF_COEF[tap];
      end
    end
    return rom;
  endfunction

  localparam coef_rom_t COEF_ROM = pad_coefficients();

  localparam logic [TAP_W-1:0] LAST_TAP = TAP_W'(CF_TAPS - 1);
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(CF_TAPS);
  localparam logic [DFILL_W-1:0] FULL_DFILL = DFILL_W'(CF_BLOCK);
  localparam logic [BURST_PHASE_W-1:0] OUTPUT_PHASE = BURST_PHASE_W'(CF_DECIM - 1);
  localparam logic [BLOCK_W-1:0] LAST_IN_BLOCK = BLOCK_W'(CF_BLOCK - 1);
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (CF_SHIFT - 1);

  // Largest filter output, so that a shift by 7 still fits the mantissa
  localparam logic signed [CIC_OUT_W-1:0] Y_MAX = CIC_OUT_W'((2 ** (MAX_EXP + CF_MANT_W - 1)) -
                                                             (2 ** (MAX_EXP - 1)) - 1);
  localparam logic signed [CIC_OUT_W-1:0] Y_MIN = -CIC_OUT_W'(2 ** (CIC_OUT_W - 1));

  // Limits of a block for each exponent
  function automatic logic signed [NORM_W-1:0] high_limit(int exponent);
    if (exponent == 0) begin
      return NORM_W'(2 ** (CF_MANT_W - 1) - 1);
    end
    return NORM_W'(2 ** (exponent + CF_MANT_W - 1) - 2 ** (exponent - 1) - 1);
  endfunction

  function automatic logic signed [NORM_W-1:0] low_limit(int exponent);
    if (exponent == 0) begin
      return -NORM_W'(2 ** (CF_MANT_W - 1));
    end
    return -NORM_W'(2 ** (exponent + CF_MANT_W - 1) + 2 ** (exponent - 1));
  endfunction

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WRITE,
    ST_READ_DELAY,
    ST_TAPS,
    ST_WAIT,
    ST_STORE
  } state_e;

  // Burst capture, part 2a is I and part 2a+1 is Q of antenna a
  logic signed [CIC_OUT_W-1:0] capture_r[NUM_PARTS][NUM_CHANNELS];
  chan_mask_t capture_restart_r;
  chan_mask_t pending_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_valid[lane]) begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          capture_r[2*antenna][i_channel[lane]]   <= i_i[lane][antenna];
          capture_r[2*antenna+1][i_channel[lane]] <= i_q[lane][antenna];
        end
        capture_restart_r[i_channel[lane]] <= i_restart[lane];
      end
    end
  end

  // Burst and period count
  logic [BURST_PHASE_W-1:0] burst_phase_r;
  period_t period_r;
  chan_mask_t work_r;
  chan_mask_t work_nxt;
  logic work_output_r;
  period_t work_period_r;

  state_e state_r;
  state_e state_nxt;
  chan_t job_channel_r;
  chan_t next_channel;

  always_comb begin
    next_channel = '0;
    for (int channel = NUM_CHANNELS - 1; channel >= 0; channel--) begin
      if (work_r[channel]) begin
        next_channel = chan_t'(channel);
      end
    end
  end

  always_comb begin
    work_nxt = work_r;
    if (state_r == ST_IDLE && work_r != '0) begin
      work_nxt[next_channel] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      work_r <= '0;
      burst_phase_r <= '0;
      period_r <= '0;
      work_output_r <= 1'b0;
      work_period_r <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_valid[lane]) begin
          pending_r[i_channel[lane]] <= 1'b1;
        end
      end
      work_r <= work_nxt;

      if (i_burst_end) begin
        pending_r <= '0;
        work_r <= pending_r;
        work_output_r <= (burst_phase_r == OUTPUT_PHASE);
        work_period_r <= period_r;
        burst_phase_r <= burst_phase_r + BURST_PHASE_W'(1);
        if (burst_phase_r == OUTPUT_PHASE) begin
          period_r <= period_r + PERIOD_W'(1);
        end
      end
    end
  end

  // Per-channel state
  logic [TAP_W-1:0] wptr_r[NUM_CHANNELS];
  logic [FILL_W-1:0] fill_r[NUM_CHANNELS];
  logic [DFILL_W-1:0] dfill_r[NUM_CHANNELS];
  exponent_t exp_r[NUM_ANTENNAS][NUM_CHANNELS];
  logic signed [CIC_OUT_W-1:0] bmax_r[NUM_ANTENNAS][NUM_CHANNELS];
  logic signed [CIC_OUT_W-1:0] bmin_r[NUM_ANTENNAS][NUM_CHANNELS];

  // Job registers
  logic [TAP_W-1:0] job_pos_r;
  logic [FILL_W-1:0] job_fill_r;
  logic [TAP_W-1:0] tap_r;
  logic [TAP_W-1:0] tap_addr_r;
  logic restart;
  logic [TAP_W-1:0] start_pos;
  logic [FILL_W-1:0] start_fill;
  logic [FILL_W-1:0] new_fill;
  logic [BLOCK_W-1:0] delay_slot;
  logic y_ready_r;

  assign restart = capture_restart_r[job_channel_r];
  assign start_pos = restart ? '0 : wptr_r[job_channel_r];
  assign start_fill = restart ? '0 : fill_r[job_channel_r];
  assign new_fill = (start_fill == FULL_FILL) ? FULL_FILL : start_fill + FILL_W'(1);
  assign delay_slot = work_period_r[BLOCK_W-1:0];

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (work_r != '0) begin
          state_nxt = ST_WRITE;
        end
      end
      ST_WRITE: begin
        state_nxt = work_output_r ? ST_READ_DELAY : ST_IDLE;
      end
      ST_READ_DELAY: begin
        state_nxt = ST_TAPS;
      end
      ST_TAPS: begin
        if (tap_r == LAST_TAP) begin
          state_nxt = ST_WAIT;
        end
      end
      ST_WAIT: begin
        if (y_ready_r) begin
          state_nxt = ST_STORE;
        end
      end
      ST_STORE: begin
        state_nxt = ST_IDLE;
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
    if (state_r == ST_IDLE) begin
      job_channel_r <= next_channel;
    end
    if (state_r == ST_WRITE) begin
      job_pos_r  <= start_pos;
      job_fill_r <= new_fill;
    end
    if (state_r == ST_READ_DELAY) begin
      tap_r <= '0;
      tap_addr_r <= job_pos_r;
    end else if (state_r == ST_TAPS) begin
      tap_r <= tap_r + TAP_W'(1);
      tap_addr_r <= (tap_addr_r == '0) ? LAST_TAP : tap_addr_r - TAP_W'(1);
    end
  end

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [OFFSET_W-1:0] ram_offset;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  logic [WORD_W-1:0] capture_word;
  logic [WORD_W-1:0] y_word;
  logic signed [CIC_OUT_W-1:0] ram_part[NUM_PARTS];
  logic signed [CIC_OUT_W-1:0] y_r[NUM_PARTS];

  // RAM word fields: each antenna owns 38 bits with I above Q, so part p sits in field p^1
  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      capture_word[(part^1)*CIC_OUT_W+:CIC_OUT_W] = capture_r[part][job_channel_r];
      y_word[(part^1)*CIC_OUT_W+:CIC_OUT_W] = y_r[part];
      ram_part[part] = $signed(ram_rdata[(part^1)*CIC_OUT_W+:CIC_OUT_W]);
    end
  end

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_offset = OFFSET_W'(start_pos);
    ram_wdata = capture_word;
    case (state_r)
      ST_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end
      ST_READ_DELAY: begin
        ram_en = 1'b1;
        ram_offset = OFFSET_W'(DELAY_BASE) + OFFSET_W'(delay_slot);
      end
      ST_TAPS: begin
        ram_en = 1'b1;
        ram_offset = OFFSET_W'(tap_addr_r);
      end
      ST_STORE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_offset = OFFSET_W'(DELAY_BASE) + OFFSET_W'(delay_slot);
        ram_wdata = y_word;
      end
      default: begin
      end
    endcase
    ram_addr = {job_channel_r, ram_offset};
  end

  lrx_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // MAC pipeline
  logic m1_valid_r;
  logic m1_keep_r;
  logic m1_first_r;
  logic m1_last_r;
  logic signed [CF_COEF_W-1:0] m1_coef_r;
  logic m2_valid_r;
  logic m2_first_r;
  logic m2_last_r;
  logic signed [CF_COEF_W-1:0] m2_coef_r;
  logic signed [CIC_OUT_W-1:0] m2_x_r[NUM_PARTS];
  logic m3_valid_r;
  logic m3_first_r;
  logic m3_last_r;
  logic signed [PRODUCT_W-1:0] m3_product_r[NUM_PARTS];
  logic acc_done_r;
  logic signed [ACC_W-1:0] acc_r[NUM_PARTS];
  logic round_done_r;
  logic signed [ACC_W-1:0] rounded_r[NUM_PARTS];
  logic signed [CIC_OUT_W-1:0] old_r[NUM_PARTS];
  logic delay_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
      m3_valid_r <= 1'b0;
      acc_done_r <= 1'b0;
      round_done_r <= 1'b0;
      y_ready_r <= 1'b0;
      delay_read_r <= 1'b0;
    end else begin
      m1_valid_r <= (state_r == ST_TAPS);
      m2_valid_r <= m1_valid_r;
      m3_valid_r <= m2_valid_r;
      acc_done_r <= m3_valid_r && m3_last_r;
      round_done_r <= acc_done_r;
      y_ready_r <= round_done_r || (y_ready_r && state_r != ST_STORE);
      delay_read_r <= (state_r == ST_READ_DELAY);
    end

    // Tap address and coefficient
    m1_keep_r  <= FILL_W'(tap_r) < job_fill_r;
    m1_first_r <= (tap_r == '0);
    m1_last_r  <= (tap_r == LAST_TAP);
    m1_coef_r  <= COEF_ROM[tap_r];

    // History word, zero where never written
    m2_first_r <= m1_first_r;
    m2_last_r  <= m1_last_r;
    m2_coef_r  <= m1_coef_r;
    for (int part = 0; part < NUM_PARTS; part++) begin
      m2_x_r[part] <= m1_keep_r ? ram_part[part] : '0;
    end

    // Products
    m3_first_r <= m2_first_r;
    m3_last_r  <= m2_last_r;
    for (int part = 0; part < NUM_PARTS; part++) begin
      m3_product_r[part] <= m2_x_r[part] * m2_coef_r;
    end

    // Accumulate, round and clamp
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (m3_valid_r) begin
        acc_r[part] <= m3_first_r ? ACC_W'(m3_product_r[part])
                                  : acc_r[part] + ACC_W'(m3_product_r[part]);
      end
      rounded_r[part] <= acc_r[part] + ROUND_HALF;
      if (round_done_r) begin
        if ((rounded_r[part] >>> CF_SHIFT) > ACC_W'(Y_MAX)) begin
          y_r[part] <= Y_MAX;
        end else if ((rounded_r[part] >>> CF_SHIFT) < ACC_W'(Y_MIN)) begin
          y_r[part] <= Y_MIN;
        end else begin
          y_r[part] <= CIC_OUT_W'(rounded_r[part] >>> CF_SHIFT);
        end
      end
    end

    // Leaving delay-line word
    if (delay_read_r) begin
      old_r <= ram_part;
    end
  end

  // Normalization of the leaving words, each antenna by its own exponent
  exponent_t job_exp[NUM_ANTENNAS];
  logic job_delay_full;
  logic signed [NORM_W-1:0] norm_half[NUM_ANTENNAS];
  logic signed [NORM_W-1:0] norm_sum[NUM_PARTS];
  logic signed [NORM_W-1:0] norm_shifted[NUM_PARTS];
  logic signed [CF_MANT_W-1:0] mantissa[NUM_PARTS];

  assign job_delay_full = (dfill_r[job_channel_r] == FULL_DFILL);

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      job_exp[antenna] = exp_r[antenna][job_channel_r];
      norm_half[antenna] = (job_exp[antenna] == '0) ? '0 :
          NORM_W'(1) <<< (job_exp[antenna] - EXP_W'(1));
    end
    for (int part = 0; part < NUM_PARTS; part++) begin
      norm_sum[part] = job_delay_full ? NORM_W'(old_r[part]) + norm_half[part/2] : '0;
      norm_shifted[part] = norm_sum[part] >>> job_exp[part/2];
      mantissa[part] = CF_MANT_W'(norm_shifted[part]);
    end
  end

  // Block peaks
  logic block_start;
  logic signed [CIC_OUT_W-1:0] new_max[NUM_ANTENNAS];
  logic signed [CIC_OUT_W-1:0] new_min[NUM_ANTENNAS];

  assign block_start = (delay_slot == '0);

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      new_max[antenna] = block_start ? '0 : bmax_r[antenna][job_channel_r];
      new_min[antenna] = block_start ? '0 : bmin_r[antenna][job_channel_r];
      for (int part = 2 * antenna; part < 2 * antenna + 2; part++) begin
        if (y_r[part] > new_max[antenna]) begin
          new_max[antenna] = y_r[part];
        end
        if (y_r[part] < new_min[antenna]) begin
          new_min[antenna] = y_r[part];
        end
      end
    end
  end

  // Exponent choice, one cycle after the last period of a block
  logic exp_update_r;
  chan_t exp_channel_r;
  logic signed [CIC_OUT_W-1:0] exp_max_r[NUM_ANTENNAS];
  logic signed [CIC_OUT_W-1:0] exp_min_r[NUM_ANTENNAS];
  exponent_t exp_choice[NUM_ANTENNAS];

  always_comb begin
    for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
      exp_choice[antenna] = exponent_t'(MAX_EXP);
      for (int exponent = MAX_EXP; exponent >= 0; exponent--) begin
        if (NORM_W'(exp_max_r[antenna]) <= high_limit(
                exponent
            ) && NORM_W'(exp_min_r[antenna]) >= low_limit(
                exponent
            )) begin
          exp_choice[antenna] = exponent_t'(exponent);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_update_r <= 1'b0;
    end else begin
      exp_update_r <= (state_r == ST_STORE) && (delay_slot == LAST_IN_BLOCK);
    end
    exp_channel_r <= job_channel_r;
    exp_max_r <= new_max;
    exp_min_r <= new_min;
  end

  // Per-channel state update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        wptr_r[channel]  <= '0;
        fill_r[channel]  <= '0;
        dfill_r[channel] <= '0;
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          exp_r[antenna][channel]  <= '0;
          bmax_r[antenna][channel] <= '0;
          bmin_r[antenna][channel] <= '0;
        end
      end
    end else begin
      if (state_r == ST_WRITE) begin
        wptr_r[job_channel_r] <= (start_pos == LAST_TAP) ? '0 : start_pos + TAP_W'(1);
        fill_r[job_channel_r] <= new_fill;
        if (restart) begin
          dfill_r[job_channel_r] <= '0;
          for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
            exp_r[antenna][job_channel_r]  <= '0;
            bmax_r[antenna][job_channel_r] <= '0;
            bmin_r[antenna][job_channel_r] <= '0;
          end
        end
      end
      if (state_r == ST_STORE) begin
        if (!job_delay_full) begin
          dfill_r[job_channel_r] <= dfill_r[job_channel_r] + DFILL_W'(1);
        end
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          bmax_r[antenna][job_channel_r] <= new_max[antenna];
          bmin_r[antenna][job_channel_r] <= new_min[antenna];
        end
      end
      if (exp_update_r) begin
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          exp_r[antenna][exp_channel_r] <= exp_choice[antenna];
        end
      end
    end
  end

  // Output
  logic out_valid_r;
  cf_sample_t out_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= (state_r == ST_STORE);
    end
    if (state_r == ST_STORE) begin
      out_sample_r.channel <= job_channel_r;
      out_sample_r.period  <= work_period_r;
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        out_sample_r.lane[antenna].exponent <= job_exp[antenna];
        out_sample_r.lane[antenna].i <= mantissa[2*antenna];
        out_sample_r.lane[antenna].q <= mantissa[2*antenna+1];
      end
    end
  end

  assign o_valid  = out_valid_r;
  assign o_sample = out_sample_r;

`ifndef SYNTHESIS
  // A burst is fully processed before the next one ends
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_burst_end |-> work_r == '0 && state_r == ST_IDLE);

  // No capture overwrites a channel still waiting
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : gen_capture_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[lane] |-> !work_r[i_channel[lane]] && !i_burst_end);
  end

  // Output spacing at the channel-filter boundary
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |=> !o_valid [* BOUNDARY_MIN_SPACING - 1]);

  // The job channel stays put while its job runs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_IDLE && state_r != ST_WRITE |-> $stable(
      job_channel_r
  ));

  // The normalized mantissa is never clipped
  for (genvar part = 0; part < NUM_PARTS; part++) begin : gen_norm_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_STORE |-> norm_shifted[part] == NORM_W'(mantissa[part]));
  end

  // No history word is used before it was written since the last restart
  logic [ RAM_DEPTH-1:0] written_r;
  logic [RAM_ADDR_W-1:0] tap_read_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (state_r == ST_WRITE && restart) begin
        for (int offset = 0; offset < CHANNEL_WORDS; offset++) begin
          written_r[{job_channel_r, OFFSET_W'(offset)}] <= 1'b0;
        end
      end
      if (ram_en && ram_we) begin
        written_r[ram_addr] <= 1'b1;
      end
    end
    tap_read_addr_r <= ram_addr;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m1_valid_r && m1_keep_r |-> written_r[tap_read_addr_r]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      delay_read_r && job_delay_full |-> written_r[tap_read_addr_r]);

  // Drain of an antenna fed zeros. We count, per channel and antenna, the whole
  // output periods whose CIC words were all zero, taken from the input ports so
  // that a fault in the capture cannot hide. After 24 such periods the FIR
  // history is clear, after 40 the leaving delay-line word is zero, and the
  // exponent is zero once a whole block of zero outputs has ended, which is 40
  // periods plus the period's place in its block. A restart on a zero word
  // makes the antenna quiet, which clears everything at once.
  localparam int FIR_DRAIN_PERIODS = CF_TAPS / CF_DECIM;
  localparam int DRAIN_PERIODS = FIR_DRAIN_PERIODS + CF_BLOCK;
  localparam int EXP_DRAIN_PERIODS = DRAIN_PERIODS + CF_BLOCK - 1;
  localparam int DRAIN_COUNT_W = $clog2(EXP_DRAIN_PERIODS + 1);
  localparam logic [DRAIN_COUNT_W-1:0] DRAIN_COUNT_MAX = DRAIN_COUNT_W'(EXP_DRAIN_PERIODS);

  logic [NUM_ANTENNAS-1:0] input_zero_r[NUM_CHANNELS];
  chan_mask_t input_restart_r;
  logic [NUM_ANTENNAS-1:0] quiet_r[NUM_CHANNELS];
  logic [NUM_ANTENNAS-1:0] period_live_r[NUM_CHANNELS];
  logic [DRAIN_COUNT_W-1:0] drain_count_r[NUM_CHANNELS][NUM_ANTENNAS];

  // Zero input words of each burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_restart_r <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        input_zero_r[channel] <= '0;
      end
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_valid[lane]) begin
          input_restart_r[i_channel[lane]] <= i_restart[lane];
          for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
            input_zero_r[i_channel[lane]][antenna] <= i_i[lane][antenna] == '0 &&
                                                      i_q[lane][antenna] == '0;
          end
        end
      end
    end
  end

  // Whole zero periods, counted on the history write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        quiet_r[channel] <= '0;
        period_live_r[channel] <= '0;
        for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
          drain_count_r[channel][antenna] <= '0;
        end
      end
    end else if (state_r == ST_WRITE) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        quiet_r[job_channel_r][antenna] <=
            (input_restart_r[job_channel_r] || quiet_r[job_channel_r][antenna]) &&
            input_zero_r[job_channel_r][antenna];
        if (!input_zero_r[job_channel_r][antenna]) begin
          drain_count_r[job_channel_r][antenna] <= '0;
          period_live_r[job_channel_r][antenna] <= !work_output_r;
        end else if (work_output_r) begin
          period_live_r[job_channel_r][antenna] <= 1'b0;
          if (!period_live_r[job_channel_r][antenna] &&
              drain_count_r[job_channel_r][antenna] != DRAIN_COUNT_MAX) begin
            drain_count_r[job_channel_r][antenna] <= drain_count_r[job_channel_r][antenna] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_quiet_check
    logic [DRAIN_COUNT_W-1:0] drain_count;
    logic quiet;
    logic fir_drained;
    logic drained;
    logic exp_drained;

    assign drain_count = drain_count_r[job_channel_r][antenna];
    assign quiet = quiet_r[job_channel_r][antenna];
    assign fir_drained = quiet || drain_count >= DRAIN_COUNT_W'(FIR_DRAIN_PERIODS);
    assign drained = quiet || drain_count >= DRAIN_COUNT_W'(DRAIN_PERIODS);
    assign exp_drained = quiet ||
        drain_count >= DRAIN_COUNT_W'(DRAIN_PERIODS) + DRAIN_COUNT_W'(delay_slot);

    // FIR sum before rounding
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_STORE && fir_drained |->
        acc_r[2*antenna] == '0 && acc_r[2*antenna+1] == '0 &&
        y_r[2*antenna] == '0 && y_r[2*antenna+1] == '0)
    else $error("FIR not drained, channel %0d period %0d", job_channel_r, work_period_r);

    // Leaving word before the shift, so that no exponent can round a residue away
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_STORE && drained |->
        (!job_delay_full || (old_r[2*antenna] == '0 && old_r[2*antenna+1] == '0)) &&
        mantissa[2*antenna] == '0 && mantissa[2*antenna+1] == '0)
    else $error("delay line not drained, channel %0d period %0d", job_channel_r, work_period_r);

    // Block exponent
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_STORE && exp_drained |-> job_exp[antenna] == '0)
    else $error("exponent not drained, channel %0d period %0d", job_channel_r, work_period_r);

    cover_antenna_drained :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_STORE && !quiet && drain_count == DRAIN_COUNT_W'(DRAIN_PERIODS));

    cover_antenna_drained_exponent :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r == ST_STORE && drained && !exp_drained && job_exp[antenna] != '0);
  end
`endif

endmodule
