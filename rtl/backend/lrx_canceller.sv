// Adjacent-channel interference canceller. Every channel-filter sample leaves
// in the cycle it arrives, a victim's with the output computed for its period
// when the victim's previous sample arrived. Each victim sample then goes into
// the delay line and starts a compute on one shared engine: the source's ring
// window against the victim's taps gives the leakage, which is subtracted from
// the sample D periods back in headroom mode, and the error updates the taps.

module lrx_canceller
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  chan_mask_t                                   i_enable,
    input  chan_mask_t                                   i_cancel_enable,
    input  logic         [NUM_CHANNELS-1:0][ CHAN_W-1:0] i_cancel_source,
    input  cancel_step_t                                 i_step_fast,
    input  cancel_step_t                                 i_step_slow,
    input  logic         [NUM_CHANNELS-1:0][PHASE_W-1:0] i_phase_increment,
    input  chan_mask_t                                   i_retune,
    input  logic                                         i_valid,
    input  cf_sample_t                                   i_sample,
    output logic                                         o_valid,
    output cf_sample_t                                   o_sample,
    input  logic                                         i_symbol_valid,
    input  symbol_t                                      i_symbol,
    input  chan_mask_t                                   i_acquiring,
    input  chan_mask_t                                   i_frame_active,
    input  chan_t                                        i_reference_channel,
    input  period_t                                      i_reference_period,
    output logic                                         o_reference,
    output chan_mask_t                                   o_victim,
    output chan_event_t                                  o_saturation
);

  localparam int MAX_EXP = 2 ** EXP_W - 1;
  localparam int LANES_W = NUM_ANTENNAS * $bits(cf_lane_t);
  localparam int PERIODS = 2 ** PERIOD_W;
  localparam int BLOCK_W = $clog2(CF_BLOCK);
  localparam period_t DELAY_OFFSET = PERIOD_W'(PERIODS + 1 - CANCEL_DELAY);
  localparam period_t WINDOW_OFFSET = PERIOD_W'(PERIODS + CANCEL_LEAD + 1 - CANCEL_DELAY);
  localparam period_t FIRST_OFFSET = PERIOD_W'(2 * PERIODS + CANCEL_LEAD + 2 - CANCEL_DELAY
                                               - CANCEL_TAPS);
  localparam period_t TAP_SPAN = PERIOD_W'(CANCEL_TAPS);
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(CANCEL_DELAY);
  localparam logic [FILL_W-1:0] READ_FILL = FILL_W'(CANCEL_DELAY - 1);
  localparam candidate_t LAST_CANDIDATE = CANDIDATE_W'(CANDIDATES - 1);
  localparam exponent_t TOP_EXPONENT = EXP_W'(MAX_EXP);
  localparam int ACQUIRE_W = $clog2(CANCEL_ACQUIRE_HOLD + 1);
  localparam logic [ACQUIRE_W-1:0] ACQUIRE_START = ACQUIRE_W'(CANCEL_ACQUIRE_HOLD);

  typedef cf_lane_t [NUM_ANTENNAS-1:0] lanes_t;

  // Settings taken at the rising enable
  chan_mask_t enabled_r;
  chan_mask_t victim_r;
  chan_t source_r[NUM_CHANNELS];
  chan_mask_t rising;
  chan_mask_t start_toggle;
  period_t start_ready[NUM_CHANNELS];

  assign rising = i_enable & ~enabled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= '0;
      victim_r  <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        source_r[channel] <= '0;
      end
    end else begin
      enabled_r <= i_enable;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          victim_r[channel] <= 1'b0;
        end else if (rising[channel]) begin
          victim_r[channel] <= i_cancel_enable[channel];
          source_r[channel] <= i_cancel_source[channel];
        end
      end
    end
  end

  assign o_victim = victim_r;

  // Arrival
  chan_t arrive_channel;
  chan_t arrive_source;
  logic arrive_victim;
  logic arrive_active;
  chan_mask_t retune_hit;

  assign arrive_channel = i_sample.channel;
  assign arrive_source = source_r[arrive_channel];
  assign arrive_victim = i_valid && victim_r[arrive_channel];
  assign arrive_active = arrive_source != arrive_channel && i_enable[arrive_source]
                         && !victim_r[arrive_source];

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      retune_hit[channel] = i_retune[channel] || i_retune[source_r[channel]];
    end
  end

  // Per-victim state of the sample path, cleared when the enable rises, so
  // that a disable never disturbs a compute already running
  chan_mask_t computed_r;
  lanes_t stored_lanes_r[NUM_CHANNELS];
  chan_mask_t stored_reference_r;
  logic [FILL_W-1:0] fill_r[NUM_CHANNELS];
  chan_mask_t retune_pending_r;
  chan_mask_t dropped_r;
  chan_mask_t keep;
  logic [ACQUIRE_W-1:0] acquire_hold_r[NUM_CHANNELS];

  // Sample path, no added cycle
  assign o_valid = i_valid;

  always_comb begin
    o_sample = i_sample;
    if (victim_r[arrive_channel]) begin
      o_sample.lane = computed_r[arrive_channel] ? stored_lanes_r[arrive_channel] : '0;
    end
  end


  // Retunes wait for the victim's next sample, and a compute started before
  // a disable writes nothing back after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retune_pending_r <= '0;
      dropped_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (!i_enable[channel]) begin
          retune_pending_r[channel] <= 1'b0;
          dropped_r[channel] <= 1'b1;
        end else if (arrive_victim && arrive_channel == chan_t'(channel)) begin
          retune_pending_r[channel] <= 1'b0;
          dropped_r[channel] <= 1'b0;
        end else if (retune_hit[channel]) begin
          retune_pending_r[channel] <= 1'b1;
        end
      end
    end
  end

  assign keep = i_enable & ~dropped_r;

  // Compute launch, held until the next one
  logic job_valid_r;
  chan_t job_channel_r;
  chan_t job_source_r;
  period_t job_period_r;
  lanes_t job_lanes_r;
  logic job_active_r;
  logic job_retune_r;
  logic job_first_r;
  logic job_filled_r;
  logic job_block_start_r;
  logic job_acquiring_r;
  logic job_acquire_held_r;
  logic [ACQUIRE_W-1:0] job_acquire_hold_r;
  logic job_frame_r;
  cancel_step_t job_step_fast_r;
  cancel_step_t job_step_slow_r;
  logic [PHASE_W-1:0] job_difference_r;
  period_t job_window_r;
  slot_t job_first_slot_r;
  logic [DELAY_POS_W-1:0] job_read_position_r;
  tap_address_t job_tap_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
    end else begin
      job_valid_r <= arrive_victim;
    end
    if (arrive_victim) begin
      job_channel_r <= arrive_channel;
      job_source_r <= arrive_source;
      job_period_r <= i_sample.period;
      job_lanes_r <= i_sample.lane;
      job_active_r <= arrive_active;
      job_retune_r <= retune_pending_r[arrive_channel] || retune_hit[arrive_channel];
      job_first_r <= !computed_r[arrive_channel];
      job_filled_r <= fill_r[arrive_channel] >= READ_FILL;
      job_block_start_r <= BLOCK_W'(i_sample.period + 1'b1) == '0;
      job_acquiring_r <= i_acquiring[arrive_channel];
      job_acquire_held_r <= acquire_hold_r[arrive_channel] != '0;
      if (i_acquiring[arrive_channel]) begin
        job_acquire_hold_r <= ACQUIRE_START;
      end else if (acquire_hold_r[arrive_channel] != '0) begin
        job_acquire_hold_r <= acquire_hold_r[arrive_channel] - 1'b1;
      end else begin
        job_acquire_hold_r <= '0;
      end
      job_frame_r <= i_frame_active[arrive_channel];
      job_step_fast_r <= i_step_fast;
      job_step_slow_r <= i_step_slow;
      job_difference_r <= i_phase_increment[arrive_source] - i_phase_increment[arrive_channel];
      job_window_r <= i_sample.period + WINDOW_OFFSET;
      job_first_slot_r <= SLOT_W'((i_sample.period + FIRST_OFFSET) >> SLOT_LSB);
      job_read_position_r <= DELAY_POS_W'(i_sample.period + DELAY_OFFSET);
      job_tap_base_r <= TAP_ADDR_W'(arrive_channel * CANCEL_TAPS);
    end
  end

  // Delay line of both antennas, written and read in the cycle after arrival
  logic [LANES_W-1:0] delay_word;
  lanes_t delayed_r;

  lrx_ram_1r1w #(
      .DEPTH(NUM_CHANNELS * DELAY_DEPTH),
      .WIDTH(LANES_W)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (job_valid_r),
      .i_wr_addr({job_channel_r, job_period_r[DELAY_POS_W-1:0]}),
      .i_wr_data(job_lanes_r),
      .i_rd_en  (job_valid_r),
      .i_rd_addr({job_channel_r, job_read_position_r}),
      .o_rd_data(delay_word)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        fill_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (rising[channel]) begin
          fill_r[channel] <= '0;
        end else if (job_valid_r && keep[channel] && job_channel_r == chan_t'(channel)
                     && fill_r[channel] != FULL_FILL) begin
          fill_r[channel] <= fill_r[channel] + 1'b1;
        end
      end
    end
  end

  // The acquisition keeps the slow step for ACQUIRE_HOLD more computes, which
  // cover the replay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        acquire_hold_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (rising[channel]) begin
          acquire_hold_r[channel] <= '0;
        end else if (job_valid_r && keep[channel] && job_channel_r == chan_t'(channel)) begin
          acquire_hold_r[channel] <= job_acquire_hold_r;
        end
      end
    end
  end

  // Clears of the taps and the phase difference. An inactive pairing clears
  // them in every compute and takes the source's burst start as applied.
  chan_mask_t applied_r;
  logic clear_start;
  logic follow_start;
  logic clear_r;
  logic stage2_r;

  assign clear_start = start_toggle[job_source_r] != applied_r[job_channel_r] && period_due(
      job_period_r, start_ready[job_source_r]
  );
  assign follow_start = clear_start || !job_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      applied_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (rising[channel]) begin
          applied_r[channel] <= start_toggle[i_cancel_source[channel]];
        end else if (job_valid_r && follow_start && keep[channel]
                     && job_channel_r == chan_t'(channel)) begin
          applied_r[channel] <= start_toggle[job_source_r];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r  <= 1'b0;
      stage2_r <= 1'b0;
    end else begin
      clear_r  <= job_valid_r && (job_retune_r || follow_start);
      stage2_r <= job_valid_r;
    end
    if (stage2_r) begin
      delayed_r <= job_filled_r ? lanes_t'(delay_word) : '0;
    end
  end

  // Phase difference and rotation
  rotation_t rotation_cos;
  rotation_t rotation_sin;

  lrx_canceller_phase u_phase (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_restart   (rising),
      .i_keep      (keep),
      .i_valid     (stage2_r),
      .i_channel   (job_channel_r),
      .i_clear     (clear_r),
      .i_difference(job_difference_r),
      .o_cos       (rotation_cos),
      .o_sin       (rotation_sin)
  );

  // Ring reads of the source's window, one slot a cycle
  logic read_busy_r;
  candidate_t read_index_r;
  logic ring_read;
  slot_t ring_slot;
  ring_entry_t ring_entry;
  logic ring_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_busy_r  <= 1'b0;
      read_index_r <= '0;
    end else if (arrive_victim) begin
      read_busy_r  <= 1'b1;
      read_index_r <= '0;
    end else if (read_busy_r) begin
      read_busy_r  <= read_index_r != LAST_CANDIDATE;
      read_index_r <= read_index_r + 1'b1;
    end
  end

  assign ring_read = read_busy_r && job_active_r;
  assign ring_slot = job_first_slot_r + SLOT_W'(read_index_r);

  lrx_canceller_ring u_ring (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_restart       (rising),
      .i_sample_valid  (i_valid),
      .i_sample_channel(arrive_channel),
      .i_symbol_valid  (i_symbol_valid),
      .i_symbol        (i_symbol),
      .i_read          (ring_read),
      .i_read_channel  (job_source_r),
      .i_read_slot     (ring_slot),
      .o_read_entry    (ring_entry),
      .o_read_written  (ring_written),
      .o_start_toggle  (start_toggle),
      .o_start_ready   (start_ready)
  );

  logic fetch_valid_r;
  logic fetch_first_r;
  logic fetch_last_r;
  candidate_t fetch_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= read_busy_r;
    end
    fetch_first_r <= read_busy_r && read_index_r == '0;
    fetch_last_r  <= read_busy_r && read_index_r == LAST_CANDIDATE;
    fetch_index_r <= read_index_r;
  end

  // Usable rule of each candidate
  logic cand_valid_r;
  logic cand_first_r;
  logic cand_last_r;
  candidate_t cand_index_r;
  ring_entry_t cand_entry_r;
  logic cand_written_r;
  period_t cand_distance;
  tap_index_t cand_tap;
  logic cand_usable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
    end else begin
      cand_valid_r <= fetch_valid_r;
    end
    cand_first_r <= fetch_first_r;
    cand_last_r <= fetch_last_r;
    cand_index_r <= fetch_index_r;
    cand_entry_r <= ring_entry;
    cand_written_r <= ring_written;
  end

  assign cand_distance = job_window_r - cand_entry_r.position;
  assign cand_tap = TAP_INDEX_W'(cand_distance);
  assign cand_usable = cand_valid_r && job_active_r && cand_written_r
                       && cand_distance < TAP_SPAN
                       && period_due(
      job_period_r, cand_entry_r.ready
  ) && cand_entry_r.squelch;

  // Usable set of the compute
  logic any_usable_r;
  exponent_t emax_r[NUM_ANTENNAS];

  always_ff @(posedge i_clk) begin
    if (cand_valid_r) begin
      any_usable_r <= (!cand_first_r && any_usable_r) || cand_usable;
      for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
        if (cand_first_r || (cand_usable && cand_entry_r.lane[lane].exponent > emax_r[lane])) begin
          emax_r[lane] <= cand_usable ? cand_entry_r.lane[lane].exponent : '0;
        end
      end
    end
  end

  // Block mode, step and update setting, once the usable set is known
  logic summary_valid_r;
  logic [NUM_ANTENNAS-1:0] mode_r[NUM_CHANNELS];
  logic [NUM_ANTENNAS-1:0] mode_now;
  logic [NUM_ANTENNAS-1:0] cancel_r;
  logic referenced_r;
  logic hold_r;
  logic rise_valid;
  logic rise_hold;
  logic slow_step;
  cancel_step_t step;
  norm_t norm_r[NUM_ANTENNAS];
  logic [NUM_ANTENNAS-1:0] update_enable_r;
  chan_t update_channel_r;
  tap_address_t update_tap_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      summary_valid_r <= 1'b0;
    end else begin
      summary_valid_r <= cand_valid_r && cand_last_r;
    end
    if (rise_valid) begin
      hold_r <= rise_hold;
    end
  end

  assign slow_step = job_acquiring_r || job_acquire_held_r || job_frame_r || hold_r;
  assign step = slow_step ? job_step_slow_r : job_step_fast_r;

  logic [NUM_ANTENNAS-1:0] cancel_now;

  always_comb begin
    for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
      if (job_block_start_r || job_first_r) begin
        mode_now[lane] = job_active_r && delayed_r[lane].exponent != TOP_EXPONENT && any_usable_r;
      end else begin
        mode_now[lane] = mode_r[job_channel_r][lane];
      end
      cancel_now[lane] = mode_now[lane] && delayed_r[lane].exponent != TOP_EXPONENT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cancel_r <= '0;
      update_enable_r <= '0;
      referenced_r <= 1'b0;
    end else if (summary_valid_r) begin
      cancel_r <= cancel_now;
      update_enable_r <= any_usable_r ? cancel_now : '0;
      referenced_r <= any_usable_r && |cancel_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (summary_valid_r) begin
      for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
        norm_r[lane] <= NORM_W'({emax_r[lane], 1'b0}) + NORM_W'(step);
      end
      update_channel_r  <= job_channel_r;
      update_tap_base_r <= job_tap_base_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        mode_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (rising[channel]) begin
          mode_r[channel] <= '0;
        end else if (summary_valid_r && keep[channel] && job_channel_r == chan_t'(channel)) begin
          mode_r[channel] <= mode_now;
        end
      end
    end
  end

  // Rise detector on the delay line's input
  lrx_canceller_rise u_rise (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (i_enable),
      .i_valid  (job_valid_r),
      .i_channel(job_channel_r),
      .i_lane   (job_lanes_r),
      .o_valid  (rise_valid),
      .o_hold   (rise_hold)
  );

  // Taps, the candidate buffer and the update pass
  logic leak_valid;
  logic leak_first;
  logic leak_last;
  tap_word_t leak_taps;
  sym_lanes_t leak_lanes;
  logic [NUM_ANTENNAS-1:0] error_valid;
  logic update_issue;
  sym_lanes_t update_lanes;
  tap_word_t update_taps;
  tap_word_t new_taps;

  lrx_canceller_taps u_taps (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_restart        (rising),
      .i_keep           (keep),
      .i_clear          (clear_r),
      .i_channel        (job_channel_r),
      .i_tap_base       (job_tap_base_r),
      .i_cand_valid     (cand_valid_r),
      .i_cand_first     (cand_first_r),
      .i_cand_last      (cand_last_r),
      .i_cand_index     (cand_index_r),
      .i_cand_usable    (cand_usable),
      .i_cand_tap       (cand_tap),
      .i_cand_lanes     (cand_entry_r.lane),
      .o_leak_valid     (leak_valid),
      .o_leak_first     (leak_first),
      .o_leak_last      (leak_last),
      .o_leak_taps      (leak_taps),
      .o_leak_lanes     (leak_lanes),
      .i_update_start   (error_valid[ANTENNA_A]),
      .i_update_channel (update_channel_r),
      .i_update_tap_base(update_tap_base_r),
      .i_update_write   (|update_enable_r),
      .o_update_valid   (update_issue),
      .o_update_lanes   (update_lanes),
      .o_update_taps    (update_taps),
      .i_new_taps       (new_taps)
  );

  // Datapath of each antenna, in lockstep
  logic [NUM_ANTENNAS-1:0] out_valid;
  lanes_t out_lanes;
  logic [NUM_ANTENNAS-1:0] out_saturated;

  for (genvar lane = 0; lane < NUM_ANTENNAS; lane++) begin : gen_antenna
    lrx_canceller_lms u_lms (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_leak_valid   (leak_valid),
        .i_leak_first   (leak_first),
        .i_leak_last    (leak_last),
        .i_leak_tap     (leak_taps[lane]),
        .i_leak_symbol  (leak_lanes[lane]),
        .i_cos          (rotation_cos),
        .i_sin          (rotation_sin),
        .i_delayed      (delayed_r[lane]),
        .i_cancel       (cancel_r[lane]),
        .i_update_valid (update_issue),
        .i_update_symbol(update_lanes[lane]),
        .i_update_norm  (norm_r[lane]),
        .i_update_enable(update_enable_r[lane]),
        .i_update_tap   (update_taps[lane]),
        .o_out_valid    (out_valid[lane]),
        .o_out          (out_lanes[lane]),
        .o_saturated    (out_saturated[lane]),
        .o_error_valid  (error_valid[lane]),
        .o_tap          (new_taps[lane])
    );
  end

  // Stored output of the victim's next period
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      computed_r <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (rising[channel]) begin
          computed_r[channel] <= 1'b0;
        end else if (out_valid[ANTENNA_A] && keep[channel] && job_channel_r == chan_t'(channel)) begin
          computed_r[channel] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_valid[ANTENNA_A]) begin
      stored_lanes_r[job_channel_r] <= out_lanes;
      stored_reference_r[job_channel_r] <= referenced_r;
    end
  end

  // Saturation event in the compute that finds it, also when a disable drops the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_saturation.valid <= 1'b0;
    end else begin
      o_saturation.valid <= out_valid[ANTENNA_A] && |out_saturated;
    end
    o_saturation.channel <= job_channel_r;
  end

  // Reference flags of the last 256 periods, written for every output
  logic flag_write_r;
  chan_t flag_channel_r;
  period_t flag_period_r;
  logic flag_value_r;
  chan_mask_t reference_r[PERIODS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_write_r <= 1'b0;
    end else begin
      flag_write_r <= i_valid;
    end
    flag_channel_r <= arrive_channel;
    flag_period_r <= i_sample.period;
    flag_value_r <= arrive_victim && computed_r[arrive_channel]
                    && stored_reference_r[arrive_channel];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int period = 0; period < PERIODS; period++) begin
        reference_r[period] <= '0;
      end
      o_reference <= 1'b0;
    end else begin
      if (flag_write_r) begin
        reference_r[flag_period_r][flag_channel_r] <= flag_value_r;
      end
      o_reference <= reference_r[i_reference_period][i_reference_channel];
    end
  end

`ifndef SYNTHESIS
  localparam int VICTIM_SPACING = NUM_CHANNELS * BOUNDARY_MIN_SPACING;
  localparam int SINCE_W = $clog2(VICTIM_SPACING + 1);
  localparam logic [SINCE_W-1:0] SINCE_MAX = SINCE_W'(VICTIM_SPACING);

  // Samples at the boundary's spacing
  sample_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |=> !i_valid [* BOUNDARY_MIN_SPACING - 1])
  else $error("lrx_canceller: samples closer than %0d cycles", BOUNDARY_MIN_SPACING);

  // A victim's samples carry consecutive periods, at least 640 cycles apart
  logic [SINCE_W-1:0] since_r[NUM_CHANNELS];
  chan_mask_t seen_r;
  period_t last_period_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!i_rst_n || !i_enable[channel]) begin
        seen_r[channel] <= 1'b0;
      end else if (arrive_victim && arrive_channel == chan_t'(channel)) begin
        seen_r[channel] <= 1'b1;
        since_r[channel] <= SINCE_W'(1);
        last_period_r[channel] <= i_sample.period;
      end else if (since_r[channel] != SINCE_MAX) begin
        since_r[channel] <= since_r[channel] + 1'b1;
      end
    end
  end

  victim_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   arrive_victim && seen_r[arrive_channel] |-> since_r[arrive_channel] == SINCE_MAX)
  else
    $error(
        "lrx_canceller: victim %0d samples closer than %0d cycles", arrive_channel, VICTIM_SPACING
    );

  victim_period_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   arrive_victim && seen_r[arrive_channel] |->
                   i_sample.period == last_period_r[arrive_channel] + 1'b1)
  else $error("lrx_canceller: victim %0d skipped a period", arrive_channel);

  // A compute starts only once the previous one has left the ring and the
  // usable rule, and the lockstep antennas stay together
  launch_spacing_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   arrive_victim |-> !read_busy_r && !fetch_valid_r && !cand_valid_r
                   && !summary_valid_r && !stage2_r)
  else $error("lrx_canceller: compute started inside the previous one's schedule");

  lockstep_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid[ANTENNA_A] == out_valid[ANTENNA_B]
                   && error_valid[ANTENNA_A] == error_valid[ANTENNA_B])
  else $error("lrx_canceller: antenna datapaths out of step");

  // Settings held while the channel stays enabled
  chan_mask_t enabled_seen_r;
  chan_mask_t victim_seen_r;
  chan_t source_seen_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    enabled_seen_r <= i_rst_n ? enabled_r : '0;
    victim_seen_r  <= victim_r;
    source_seen_r  <= source_r;
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_settings_check
    settings_held_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     enabled_r[channel] && enabled_seen_r[channel] |->
                     victim_r[channel] == victim_seen_r[channel]
                     && source_r[channel] == source_seen_r[channel])
    else $error("lrx_canceller: settings of channel %0d changed while enabled", channel);
  end

  // A channel that is not a victim leaves exactly as it entered
  pass_through_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !victim_r[arrive_channel] |-> o_sample == i_sample)
  else $error("lrx_canceller: sample of channel %0d changed without a pairing", arrive_channel);

  // Shadow of every victim's input since its enable
  lanes_t shadow_r[NUM_CHANNELS][PERIODS];
  logic [PERIODS-1:0] shadow_written_r[NUM_CHANNELS];
  period_t delayed_period;
  lanes_t delayed_expected;
  logic stage3_r;

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!i_rst_n || !i_enable[channel]) begin
        shadow_written_r[channel] <= '0;
      end else if (arrive_victim && arrive_channel == chan_t'(channel)) begin
        shadow_written_r[channel][i_sample.period] <= 1'b1;
      end
    end
    if (arrive_victim) begin
      shadow_r[arrive_channel][i_sample.period] <= i_sample.lane;
    end
    stage3_r <= i_rst_n && stage2_r;
  end

  assign delayed_period = job_period_r + DELAY_OFFSET;
  assign delayed_expected = shadow_written_r[job_channel_r][delayed_period]
                            ? shadow_r[job_channel_r][delayed_period] : '0;

  // The delay line returns the input of D periods back, never one from before the enable
  delay_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stage3_r && keep[job_channel_r] |-> delayed_r == delayed_expected)
  else $error("lrx_canceller: delay line of victim %0d returned a wrong sample", job_channel_r);

  // A lane that is not cancelled, a disabled case among them, leaves as the
  // delay line gave it, and a pairing inactive at a block's decision cancels nothing
  for (genvar lane = 0; lane < NUM_ANTENNAS; lane++) begin : gen_lane_check
    uncancelled_exact_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     out_valid[ANTENNA_A] && !cancel_r[lane] |-> out_lanes[lane] == delayed_r[lane])
    else $error("lrx_canceller: uncancelled lane %0d of victim %0d changed", lane, job_channel_r);

    cancelled_exponent_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     out_valid[ANTENNA_A] && cancel_r[lane] |->
                     out_lanes[lane].exponent == delayed_r[lane].exponent + 1'b1)
    else $error("lrx_canceller: cancelled lane %0d without its headroom bit", lane);
  end

  // An inactive pairing clears the taps and phase and follows the source's
  // burst starts in every compute
  inactive_clear_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid_r && !job_active_r |=> clear_r)
  else $error("lrx_canceller: victim %0d kept its taps without an active pairing", job_channel_r);

  logic  follow_check_r;
  chan_t follow_channel_r;
  logic  follow_toggle_r;

  always_ff @(posedge i_clk) begin
    follow_check_r <= i_rst_n && job_valid_r && !job_active_r && keep[job_channel_r]
                      && !rising[job_channel_r];
    follow_channel_r <= job_channel_r;
    follow_toggle_r <= start_toggle[job_source_r];
  end

  inactive_toggle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   follow_check_r |-> applied_r[follow_channel_r] == follow_toggle_r)
  else $error("lrx_canceller: victim %0d missed its source's burst start", follow_channel_r);

  inactive_block_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   summary_valid_r && !job_active_r |-> !any_usable_r
                   && ((!job_block_start_r && !job_first_r) || mode_now == '0))
  else $error("lrx_canceller: victim %0d used symbols without an active pairing", job_channel_r);

  // Output exponent moves only at block boundaries or with the delayed sample's own
  exponent_t out_exponent_r[NUM_CHANNELS][NUM_ANTENNAS];
  exponent_t in_exponent_r [NUM_CHANNELS][NUM_ANTENNAS];

  always_ff @(posedge i_clk) begin
    if (out_valid[ANTENNA_A]) begin
      for (int lane = 0; lane < NUM_ANTENNAS; lane++) begin
        out_exponent_r[job_channel_r][lane] <= out_lanes[lane].exponent;
        in_exponent_r[job_channel_r][lane]  <= delayed_r[lane].exponent;
      end
    end
  end

  for (genvar lane = 0; lane < NUM_ANTENNAS; lane++) begin : gen_exponent_check
    output_exponent_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     out_valid[ANTENNA_A] && keep[job_channel_r] && !job_first_r
                     && out_lanes[lane].exponent != out_exponent_r[job_channel_r][lane] |->
                     job_block_start_r
                     || delayed_r[lane].exponent != in_exponent_r[job_channel_r][lane])
    else
      $error(
          "lrx_canceller: exponent of victim %0d lane %0d moved inside a block", job_channel_r, lane
      );
  end

  // Data crosses channels only through an active pairing: the ring is read
  // only for the compute's own source, and taps are written only for the
  // victim whose update pass runs
  ring_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ring_read && keep[job_channel_r] |-> job_active_r
                   && job_source_r == source_r[job_channel_r] && job_source_r != job_channel_r
                   && victim_r[job_channel_r])
  else $error("lrx_canceller: ring of channel %0d read outside an active pairing", job_source_r);

  tap_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   u_taps.write |-> victim_r[update_channel_r]
                   && update_tap_base_r == TAP_ADDR_W'(update_channel_r * CANCEL_TAPS))
  else $error("lrx_canceller: taps written outside victim %0d's update", update_channel_r);

  leak_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cand_valid_r |-> job_tap_base_r == TAP_ADDR_W'(job_channel_r * CANCEL_TAPS))
  else $error("lrx_canceller: leakage pass of victim %0d reads other taps", job_channel_r);

  // No token is written into the ring in or after its ready period, while
  // any channel is a victim
  logic token_valid_r;
  chan_t token_channel_r;
  period_t token_ready_r;
  period_t newest_r;
  logic newest_seen_r;
  period_t newest;

  always_ff @(posedge i_clk) begin
    token_valid_r   <= i_rst_n && i_symbol_valid && i_enable[i_symbol.channel];
    token_channel_r <= i_symbol.channel;
    token_ready_r   <= i_symbol.ready;
    if (!i_rst_n) begin
      newest_seen_r <= 1'b0;
    end else if (i_valid && i_enable[arrive_channel]) begin
      newest_seen_r <= 1'b1;
      newest_r <= i_sample.period;
    end
  end

  assign newest = (i_valid && i_enable[arrive_channel]) ? i_sample.period : newest_r;

  token_before_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   token_valid_r && i_enable[token_channel_r] && |victim_r
                   && (newest_seen_r || i_valid) |-> !period_due(
      newest, token_ready_r
  ))
  else
    $error(
        "lrx_canceller: token of channel %0d written in or after its ready period %0d",
        token_channel_r,
        token_ready_r
    );

  // Cover points
  logic [CANCEL_SLOTS-1:0] replay_shadow_r[NUM_CHANNELS];
  logic [CANCEL_SLOTS-1:0] slip_shadow_r[NUM_CHANNELS];
  slot_t token_slot_r;
  logic token_replay_r;
  logic token_slipped_r;
  slot_t cand_slot;
  logic usable_replay_r;

  always_ff @(posedge i_clk) begin
    token_slot_r <= SLOT_W'((i_symbol.period - period_t'(i_symbol.slip)) >> SLOT_LSB);
    token_replay_r <= i_symbol.replay;
    token_slipped_r <= i_symbol.slip != '0;
    if (token_valid_r && i_enable[token_channel_r]) begin
      replay_shadow_r[token_channel_r][token_slot_r] <= token_replay_r;
      slip_shadow_r[token_channel_r][token_slot_r]   <= token_slipped_r;
    end
    if (cand_valid_r) begin
      usable_replay_r <= (!cand_first_r && usable_replay_r)
                         || (cand_usable && replay_shadow_r[job_source_r][cand_slot]);
    end
  end

  assign cand_slot = job_first_slot_r + SLOT_W'(cand_index_r);

  // Samples of the source since each of its slots was written. Every usable
  // entry is younger than the ring age, so aging out the ring loses none.
  localparam int AGE_W = $clog2(CANCEL_RING_AGE + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(CANCEL_RING_AGE);

  logic [AGE_W-1:0] slot_age_r[NUM_CHANNELS][CANCEL_SLOTS];

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int slot = 0; slot < CANCEL_SLOTS; slot++) begin
        if (token_valid_r && i_enable[token_channel_r] && token_channel_r == chan_t'(channel)
            && token_slot_r == slot_t'(slot)) begin
          slot_age_r[channel][slot] <= '0;
        end else if (i_valid && arrive_channel == chan_t'(channel)
                     && slot_age_r[channel][slot] != AGE_LIMIT) begin
          slot_age_r[channel][slot] <= slot_age_r[channel][slot] + 1'b1;
        end
      end
    end
  end

  usable_age_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cand_usable |-> slot_age_r[job_source_r][cand_slot] < AGE_LIMIT)
  else
    $error(
        "lrx_canceller: slot %0d of channel %0d usable %0d samples after its token",
        cand_slot,
        job_source_r,
        slot_age_r[job_source_r][cand_slot]
    );

  cover_reference_replayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  summary_valid_r && any_usable_r && |cancel_now && usable_replay_r);

  cover_slip_realigned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  cand_usable && slip_shadow_r[job_source_r][cand_slot]);

  cover_slow_step_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  summary_valid_r && any_usable_r && |cancel_now && hold_r && !job_acquiring_r
                  && !job_acquire_held_r && !job_frame_r);

  cover_slow_step_acquire_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  summary_valid_r && any_usable_r && |cancel_now && job_acquire_held_r
                  && !job_acquiring_r && !job_frame_r && !hold_r);

  cover_clear_retune :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  job_valid_r && job_retune_r && !job_first_r);

  cover_clear_source_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  job_valid_r && clear_start && !job_first_r);

  cover_headroom_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_saturation.valid);

  cover_disabled_pairing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) arrive_victim && !arrive_active);
`endif

endmodule
