// Matched filter: 33-tap root-raised-cosine for sixteen channels and both
// antennas. Each input sample is written to its channel's history in RAM, one
// word holding both antennas' lanes, and the 33 taps are read back one per
// cycle into two complex MACs that share the coefficient. The exponents of the
// last 33 samples of each lane are also kept in registers, so every lane's
// largest exponent is known before the first tap arrives.

module lrx_matched_filter
  import lrx_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  chan_mask_t i_enable,
    input  logic       i_valid,
    input  cf_sample_t i_sample,
    output logic       o_valid,
    output mf_sample_t o_sample
);

  localparam int CHANNEL_WORDS = 64;
  localparam int POS_W = $clog2(CHANNEL_WORDS);
  localparam int RAM_DEPTH = NUM_CHANNELS * CHANNEL_WORDS;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int LANE_W = $bits(cf_lane_t);
  localparam int WORD_W = NUM_ANTENNAS * LANE_W;
  localparam int TAP_W = $clog2(MF_TAPS);
  localparam int FILL_W = $clog2(MF_TAPS + 1);
  localparam int NUM_PARTS = 2;
  localparam int NUM_EXPONENTS = 2 ** EXP_W;
  localparam int ALIGN_W = CF_MANT_W + 1;
  localparam int PRODUCT_W = CF_MANT_W + MF_COEF_W;
  localparam int ACC_W = PRODUCT_W + $clog2(MF_TAPS);
  localparam int MF_SHIFT = 14;
  // Coefficients padded to a power of two, so no tap index can pass the end
  typedef logic signed [MF_COEF_W-1:0] coef_rom_t[2**TAP_W];

  function automatic coef_rom_t pad_coefficients();
    coef_rom_t rom;
    for (int tap = 0; tap < 2 ** TAP_W; tap++) begin
      rom[tap] = '0;
      if (tap < MF_TAPS) begin
        rom[tap] = lrx_tables_pkg::MF_COEF[tap];
      end
    end
    return rom;
  endfunction

  localparam coef_rom_t COEF_ROM = pad_coefficients();

  localparam logic [TAP_W-1:0] LAST_TAP = TAP_W'(MF_TAPS - 1);
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(MF_TAPS);
  localparam logic signed [ACC_W-1:0] ROUND_HALF = ACC_W'(1) <<< (MF_SHIFT - 1);
  localparam logic signed [ACC_W-1:0] OUT_MAX = ACC_W'(2 ** (MF_MANT_W - 1) - 1);
  localparam logic signed [ACC_W-1:0] OUT_MIN = -ACC_W'(2 ** (MF_MANT_W - 1));

  typedef logic [MF_TAPS-1:0][EXP_W-1:0] exp_row_t;
  typedef logic signed [CF_MANT_W-1:0] mantissa_t;

  // Input register
  logic in_valid_r;
  cf_sample_t in_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
    if (i_valid) begin
      in_sample_r <= i_sample;
    end
  end

  // Per-channel state
  logic [POS_W-1:0] wptr_r[NUM_CHANNELS];
  logic [FILL_W-1:0] fill_r[NUM_CHANNELS];
  chan_mask_t clear_r;
  chan_mask_t enabled_r;
  exp_row_t exp_row_r[NUM_ANTENNAS][NUM_CHANNELS];

  chan_t in_channel;
  logic [POS_W-1:0] start_pos;
  logic [FILL_W-1:0] start_fill;
  logic [FILL_W-1:0] new_fill;
  exp_row_t new_row[NUM_ANTENNAS];

  assign in_channel = in_sample_r.channel;
  assign start_pos  = wptr_r[in_channel];
  assign start_fill = clear_r[in_channel] ? '0 : fill_r[in_channel];
  assign new_fill   = (start_fill == FULL_FILL) ? FULL_FILL : start_fill + FILL_W'(1);

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      new_row[lane] = {exp_row_r[lane][in_channel][MF_TAPS-2:0], in_sample_r.lane[lane].exponent};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        wptr_r[channel] <= '0;
        fill_r[channel] <= '0;
      end
      clear_r   <= '0;
      enabled_r <= '0;
    end else begin
      if (in_valid_r) begin
        wptr_r[in_channel]  <= start_pos + POS_W'(1);
        fill_r[in_channel]  <= new_fill;
        clear_r[in_channel] <= 1'b0;
      end
      // A rising enable wins over a clear by a sample in the same cycle
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (i_enable[channel] && !enabled_r[channel]) begin
          clear_r[channel] <= 1'b1;
        end
      end
      enabled_r <= i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
        exp_row_r[lane][in_channel] <= new_row[lane];
      end
    end
  end

  // Job registers, held from the history write to the output
  chan_t job_channel_r;
  period_t job_period_r;
  logic [FILL_W-1:0] job_fill_r;
  exp_row_t job_row_r[NUM_ANTENNAS];
  logic reading_r;
  logic [TAP_W-1:0] tap_r;
  logic [POS_W-1:0] tap_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
    end else if (in_valid_r) begin
      reading_r <= 1'b1;
    end else if (reading_r && tap_r == LAST_TAP) begin
      reading_r <= 1'b0;
    end

    if (in_valid_r) begin
      job_channel_r <= in_channel;
      job_period_r <= in_sample_r.period;
      job_fill_r <= new_fill;
      job_row_r <= new_row;
      tap_r <= '0;
      tap_pos_r <= start_pos;
    end else if (reading_r) begin
      tap_r <= tap_r + TAP_W'(1);
      tap_pos_r <= tap_pos_r - POS_W'(1);
    end
  end

  // Largest exponent of each lane's span
  logic [NUM_EXPONENTS-1:0] present_r[NUM_ANTENNAS];
  exponent_t [NUM_ANTENNAS-1:0] emax_r;
  exponent_t [NUM_ANTENNAS-1:0] emax;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      for (int value = 0; value < NUM_EXPONENTS; value++) begin
        present_r[lane][value] <= 1'b0;
        for (int tap = 0; tap < MF_TAPS; tap++) begin
          if (FILL_W'(tap) < job_fill_r && job_row_r[lane][tap] == exponent_t'(value)) begin
            present_r[lane][value] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      emax[lane] = '0;
      for (int value = 0; value < NUM_EXPONENTS; value++) begin
        if (present_r[lane][value]) begin
          emax[lane] = exponent_t'(value);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    emax_r <= emax;
  end

  // RAM port: the write in the first cycle, then one tap read per cycle
  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  cf_lane_t [NUM_ANTENNAS-1:0] read_lane;

  assign ram_en = in_valid_r || reading_r;
  assign ram_we = in_valid_r;
  assign ram_addr = in_valid_r ? {in_channel, start_pos} : {job_channel_r, tap_pos_r};
  assign ram_wdata = in_sample_r.lane;
  assign read_lane = ram_rdata;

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
  logic a1_valid_r;
  logic a1_keep_r;
  logic a1_first_r;
  logic a1_last_r;
  logic signed [MF_COEF_W-1:0] a1_coef_r;
  logic a2_valid_r;
  logic a2_first_r;
  logic a2_last_r;
  logic signed [MF_COEF_W-1:0] a2_coef_r;
  exponent_t a2_exp_r[NUM_ANTENNAS];
  mantissa_t a2_mant_r[NUM_ANTENNAS][NUM_PARTS];
  logic a3_valid_r;
  logic a3_first_r;
  logic a3_last_r;
  logic signed [MF_COEF_W-1:0] a3_coef_r;
  mantissa_t a3_aligned_r[NUM_ANTENNAS][NUM_PARTS];
  logic a4_valid_r;
  logic a4_first_r;
  logic a4_last_r;
  logic signed [PRODUCT_W-1:0] a4_product_r[NUM_ANTENNAS][NUM_PARTS];
  logic acc_done_r;
  logic signed [ACC_W-1:0] acc_r[NUM_ANTENNAS][NUM_PARTS];
  logic round_done_r;
  logic signed [ACC_W-1:0] rounded_r[NUM_ANTENNAS][NUM_PARTS];

  // Alignment to each lane's largest exponent
  exponent_t align_shift[NUM_ANTENNAS];
  logic signed [ALIGN_W-1:0] align_half[NUM_ANTENNAS];
  logic signed [ALIGN_W-1:0] align_sum[NUM_ANTENNAS][NUM_PARTS];
  logic signed [ALIGN_W-1:0] align_shifted[NUM_ANTENNAS][NUM_PARTS];

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      align_shift[lane] = emax_r[lane] - a2_exp_r[lane];
      align_half[lane] = (align_shift[lane] == '0) ? '0 :
          ALIGN_W'(1) <<< (align_shift[lane] - EXP_W'(1));
      for (int part = 0; part < NUM_PARTS; part++) begin
        align_sum[lane][part] = ALIGN_W'(a2_mant_r[lane][part]) + align_half[lane];
        align_shifted[lane][part] = align_sum[lane][part] >>> align_shift[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r   <= 1'b0;
      a2_valid_r   <= 1'b0;
      a3_valid_r   <= 1'b0;
      a4_valid_r   <= 1'b0;
      acc_done_r   <= 1'b0;
      round_done_r <= 1'b0;
    end else begin
      a1_valid_r   <= reading_r;
      a2_valid_r   <= a1_valid_r;
      a3_valid_r   <= a2_valid_r;
      a4_valid_r   <= a3_valid_r;
      acc_done_r   <= a4_valid_r && a4_last_r;
      round_done_r <= acc_done_r;
    end

    // Tap and coefficient
    a1_keep_r  <= FILL_W'(tap_r) < job_fill_r;
    a1_first_r <= (tap_r == '0);
    a1_last_r  <= (tap_r == LAST_TAP);
    a1_coef_r  <= COEF_ROM[tap_r];

    // History word, zero where absent
    a2_first_r <= a1_first_r;
    a2_last_r  <= a1_last_r;
    a2_coef_r  <= a1_coef_r;
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      a2_exp_r[lane] <= a1_keep_r ? read_lane[lane].exponent : '0;
      a2_mant_r[lane][0] <= a1_keep_r ? read_lane[lane].i : '0;
      a2_mant_r[lane][1] <= a1_keep_r ? read_lane[lane].q : '0;
    end

    // Aligned mantissas
    a3_first_r <= a2_first_r;
    a3_last_r  <= a2_last_r;
    a3_coef_r  <= a2_coef_r;
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        a3_aligned_r[lane][part] <= CF_MANT_W'(align_shifted[lane][part]);
      end
    end

    // Products on the shared coefficient
    a4_first_r <= a3_first_r;
    a4_last_r  <= a3_last_r;
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        a4_product_r[lane][part] <= a3_aligned_r[lane][part] * a3_coef_r;
      end
    end

    // Accumulate and round
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (a4_valid_r) begin
          acc_r[lane][part] <= (a4_first_r ? '0 : acc_r[lane][part])
                               + ACC_W'(a4_product_r[lane][part]);
        end
        rounded_r[lane][part] <= (acc_r[lane][part] + ROUND_HALF) >>> MF_SHIFT;
      end
    end
  end

  // Saturation and output
  logic out_valid_r;
  mf_sample_t out_sample_r;
  logic signed [MF_MANT_W-1:0] saturated[NUM_ANTENNAS][NUM_PARTS];

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      for (int part = 0; part < NUM_PARTS; part++) begin
        if (rounded_r[lane][part] > OUT_MAX) begin
          saturated[lane][part] = MF_MANT_W'(OUT_MAX);
        end else if (rounded_r[lane][part] < OUT_MIN) begin
          saturated[lane][part] = MF_MANT_W'(OUT_MIN);
        end else begin
          saturated[lane][part] = MF_MANT_W'(rounded_r[lane][part]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= round_done_r;
    end
    if (round_done_r) begin
      out_sample_r.channel <= job_channel_r;
      out_sample_r.period  <= job_period_r;
      for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
        out_sample_r.lane[lane].exponent <= emax_r[lane];
        out_sample_r.lane[lane].i <= saturated[lane][0];
        out_sample_r.lane[lane].q <= saturated[lane][1];
      end
    end
  end

  assign o_valid  = out_valid_r;
  assign o_sample = out_sample_r;

`ifndef SYNTHESIS
  // Input spacing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |=> !i_valid [* BOUNDARY_MIN_SPACING - 1]);

  // Output spacing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |=> !o_valid [* BOUNDARY_MIN_SPACING - 1]);

  // A new sample never lands on a job still reading or accumulating
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r |-> !reading_r && !a4_valid_r && !acc_done_r && !round_done_r);

  // The job channel is held until its output leaves
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_done_r |-> $stable(
      job_channel_r
  ) && $stable(
      emax_r
  ));

  // Tap index and span flags in step with the RAM read
  logic [TAP_W-1:0] a1_tap_r;
  logic [TAP_W-1:0] a2_tap_r;
  logic a2_keep_r;
  logic [NUM_ANTENNAS-1:0] lane_zero_r;

  always_ff @(posedge i_clk) begin
    a1_tap_r  <= tap_r;
    a2_tap_r  <= a1_tap_r;
    a2_keep_r <= a1_keep_r;
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      if (a2_valid_r) begin
        lane_zero_r[lane] <= (a2_first_r || lane_zero_r[lane])
                             && a2_mant_r[lane][0] == '0 && a2_mant_r[lane][1] == '0;
      end
    end
  end

  // Shadow history: every input word by channel and its own sample count
  logic [POS_W-1:0] sample_count_r[NUM_CHANNELS];
  logic [WORD_W-1:0] shadow_r[NUM_CHANNELS][CHANNEL_WORDS];
  logic [POS_W-1:0] job_count_r;
  cf_lane_t [NUM_ANTENNAS-1:0] shadow_lane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        sample_count_r[channel] <= '0;
      end
    end else if (in_valid_r) begin
      sample_count_r[in_channel] <= sample_count_r[in_channel] + POS_W'(1);
    end
    if (in_valid_r) begin
      shadow_r[in_channel][sample_count_r[in_channel]] <= in_sample_r.lane;
      job_count_r <= sample_count_r[in_channel];
    end
  end

  assign shadow_lane = shadow_r[job_channel_r][job_count_r - POS_W'(a2_tap_r)];

  for (genvar lane = 0; lane < NUM_ANTENNAS; lane++) begin : gen_lane_check
    // Both lanes of a tap come from the word of one channel and position
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        a2_valid_r && a2_keep_r |->
        a2_exp_r[lane] == shadow_lane[lane].exponent &&
        a2_mant_r[lane][0] == shadow_lane[lane].i && a2_mant_r[lane][1] == shadow_lane[lane].q);

    // Every present tap has an exponent not above its lane's largest one
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        a2_valid_r |-> a2_exp_r[lane] <= emax_r[lane]);

    // A lane whose span is all zero, such as a disabled antenna's, gives exact zeros
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        round_done_r && lane_zero_r[lane] |-> rounded_r[lane][0] == '0 && rounded_r[lane][1] == '0);

    // Aligned mantissas fit 12 bits
    for (genvar part = 0; part < NUM_PARTS; part++) begin : gen_align_check
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          a2_valid_r |->
          align_shifted[lane][part] == ALIGN_W'(CF_MANT_W'(align_shifted[lane][part])));
    end
  end

  // No present tap reads a word not written since the history was emptied
  logic [ RAM_DEPTH-1:0] written_r;
  logic [RAM_ADDR_W-1:0] read_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (in_valid_r && clear_r[in_channel]) begin
        for (int offset = 0; offset < CHANNEL_WORDS; offset++) begin
          written_r[{in_channel, POS_W'(offset)}] <= 1'b0;
        end
      end
      if (ram_en && ram_we) begin
        written_r[ram_addr] <= 1'b1;
      end
    end
    read_addr_r <= ram_addr;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a1_valid_r && a1_keep_r |-> written_r[read_addr_r]);
`endif

endmodule
