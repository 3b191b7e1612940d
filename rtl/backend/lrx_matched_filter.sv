// Matched filter: 33-tap root-raised-cosine for sixteen channels on one complex MAC.
// Each input sample is written to its channel's history in RAM and the 33 taps
// are read back one per cycle. The exponents of the last 33 samples are also
// kept in registers, so the largest exponent of the span is known before the
// first tap arrives and every tap is aligned to it ahead of the multiply.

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
  localparam int WORD_W = EXP_W + 2 * CF_MANT_W;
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
  exp_row_t exp_row_r[NUM_CHANNELS];

  chan_t in_channel;
  logic [POS_W-1:0] start_pos;
  logic [FILL_W-1:0] start_fill;
  logic [FILL_W-1:0] new_fill;
  exp_row_t new_row;

  assign in_channel = in_sample_r.channel;
  assign start_pos = wptr_r[in_channel];
  assign start_fill = clear_r[in_channel] ? '0 : fill_r[in_channel];
  assign new_fill = (start_fill == FULL_FILL) ? FULL_FILL : start_fill + FILL_W'(1);
  assign new_row = {exp_row_r[in_channel][MF_TAPS-2:0], in_sample_r.exponent};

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
      exp_row_r[in_channel] <= new_row;
    end
  end

  // Job registers, held from the history write to the output
  chan_t job_channel_r;
  period_t job_period_r;
  logic [FILL_W-1:0] job_fill_r;
  exp_row_t job_row_r;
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

  // Largest exponent of the span
  logic [NUM_EXPONENTS-1:0] present_r;
  exponent_t emax_r;
  exponent_t emax;

  always_ff @(posedge i_clk) begin
    for (int value = 0; value < NUM_EXPONENTS; value++) begin
      present_r[value] <= 1'b0;
      for (int tap = 0; tap < MF_TAPS; tap++) begin
        if (FILL_W'(tap) < job_fill_r && job_row_r[tap] == exponent_t'(value)) begin
          present_r[value] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    emax = '0;
    for (int value = 0; value < NUM_EXPONENTS; value++) begin
      if (present_r[value]) begin
        emax = exponent_t'(value);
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

  assign ram_en = in_valid_r || reading_r;
  assign ram_we = in_valid_r;
  assign ram_addr = in_valid_r ? {in_channel, start_pos} : {job_channel_r, tap_pos_r};
  assign ram_wdata = {in_sample_r.exponent, in_sample_r.i, in_sample_r.q};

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
  exponent_t a2_exp_r;
  logic signed [CF_MANT_W-1:0] a2_mant_r[NUM_PARTS];
  logic a3_valid_r;
  logic a3_first_r;
  logic a3_last_r;
  logic signed [MF_COEF_W-1:0] a3_coef_r;
  logic signed [CF_MANT_W-1:0] a3_aligned_r[NUM_PARTS];
  logic a4_valid_r;
  logic a4_first_r;
  logic a4_last_r;
  logic signed [PRODUCT_W-1:0] a4_product_r[NUM_PARTS];
  logic acc_done_r;
  logic signed [ACC_W-1:0] acc_r[NUM_PARTS];
  logic round_done_r;
  logic signed [ACC_W-1:0] rounded_r[NUM_PARTS];

  // Alignment to the largest exponent
  exponent_t align_shift;
  logic signed [ALIGN_W-1:0] align_half;
  logic signed [ALIGN_W-1:0] align_sum[NUM_PARTS];
  logic signed [ALIGN_W-1:0] align_shifted[NUM_PARTS];

  assign align_shift = emax_r - a2_exp_r;
  assign align_half  = (align_shift == '0) ? '0 : ALIGN_W'(1) <<< (align_shift - EXP_W'(1));

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      align_sum[part] = ALIGN_W'(a2_mant_r[part]) + align_half;
      align_shifted[part] = align_sum[part] >>> align_shift;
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
    a1_keep_r <= FILL_W'(tap_r) < job_fill_r;
    a1_first_r <= (tap_r == '0);
    a1_last_r <= (tap_r == LAST_TAP);
    a1_coef_r <= COEF_ROM[tap_r];

    // History word, zero where absent
    a2_first_r <= a1_first_r;
    a2_last_r <= a1_last_r;
    a2_coef_r <= a1_coef_r;
    a2_exp_r <= a1_keep_r ? ram_rdata[WORD_W-1-:EXP_W] : '0;
    a2_mant_r[0] <= a1_keep_r ? $signed(ram_rdata[2*CF_MANT_W-1-:CF_MANT_W]) : '0;
    a2_mant_r[1] <= a1_keep_r ? $signed(ram_rdata[CF_MANT_W-1:0]) : '0;

    // Aligned mantissas
    a3_first_r <= a2_first_r;
    a3_last_r <= a2_last_r;
    a3_coef_r <= a2_coef_r;
    for (int part = 0; part < NUM_PARTS; part++) begin
      a3_aligned_r[part] <= CF_MANT_W'(align_shifted[part]);
    end

    // Products
    a4_first_r <= a3_first_r;
    a4_last_r  <= a3_last_r;
    for (int part = 0; part < NUM_PARTS; part++) begin
      a4_product_r[part] <= a3_aligned_r[part] * a3_coef_r;
    end

    // Accumulate and round
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (a4_valid_r) begin
        acc_r[part] <= (a4_first_r ? '0 : acc_r[part]) + ACC_W'(a4_product_r[part]);
      end
      rounded_r[part] <= (acc_r[part] + ROUND_HALF) >>> MF_SHIFT;
    end
  end

  // Saturation and output
  logic out_valid_r;
  mf_sample_t out_sample_r;
  logic signed [MF_MANT_W-1:0] saturated[NUM_PARTS];

  always_comb begin
    for (int part = 0; part < NUM_PARTS; part++) begin
      if (rounded_r[part] > OUT_MAX) begin
        saturated[part] = MF_MANT_W'(OUT_MAX);
      end else if (rounded_r[part] < OUT_MIN) begin
        saturated[part] = MF_MANT_W'(OUT_MIN);
      end else begin
        saturated[part] = MF_MANT_W'(rounded_r[part]);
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
      out_sample_r.period <= job_period_r;
      out_sample_r.exponent <= emax_r;
      out_sample_r.i <= saturated[0];
      out_sample_r.q <= saturated[1];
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

  // Aligned mantissas fit 12 bits
  for (genvar part = 0; part < NUM_PARTS; part++) begin : gen_align_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        a2_valid_r |-> align_shifted[part] == ALIGN_W'(CF_MANT_W'(align_shifted[part])));
  end

  // Every present tap has an exponent not above the largest one
  assert property (@(posedge i_clk) disable iff (!i_rst_n) a2_valid_r |-> a2_exp_r <= emax_r);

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
