// Bypass and isolation checks of the interference canceller. The proof wraps
// the unit and this checker in lrx_canceller_formal and watches one delay
// line word (WATCHED = 1), and the unit testbench binds the checker into the
// unit with a reference of every channel and position (WATCHED = 0).
module lrx_canceller_check
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
#(
    parameter bit WATCHED = 1'b0
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input chan_mask_t                           i_enable,
    input chan_mask_t                           i_cancel_enable,
    input logic       [NUM_CHANNELS-1:0][CHAN_W-1:0] i_cancel_source,
    input logic                                 i_valid,
    input cf_sample_t                           i_sample,
    input logic                                 o_valid,
    input cf_sample_t                           o_sample,
    input chan_mask_t                           o_victim,
    // RAM ports of the delay line, the symbol ring and the taps
    input logic                                 i_delay_write,
    input logic       [CHAN_W+DELAY_POS_W-1:0]     i_delay_write_address,
    input logic                                 i_delay_read,
    input logic       [CHAN_W+DELAY_POS_W-1:0]     i_delay_read_address,
    input logic                                 i_ring_read,
    input logic       [RING_ADDR_W-1:0]         i_ring_read_address,
    input logic                                 i_tap_read,
    input tap_address_t                         i_tap_read_address,
    input logic                                 i_tap_write,
    input tap_address_t                         i_tap_write_address,
    // Watched delay line word, used with WATCHED only
    input logic       [CHAN_W+DELAY_POS_W-1:0]     i_watch_address
);

  localparam int LANES_W = NUM_ANTENNAS * $bits(cf_lane_t);
  localparam int REF_CHANNELS = WATCHED ? 1 : NUM_CHANNELS;
  localparam int REF_POSITIONS = WATCHED ? 1 : DELAY_DEPTH;
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int BLOCK_W = $clog2(CF_BLOCK);
  localparam period_t READ_BACK = PERIOD_W'(CANCEL_DELAY - 1);

  // Schedule of a compute in cycles after the sample's arrival
  localparam int RING_FIRST = 1;
  localparam int RING_LAST = RING_FIRST + CANDIDATES - 1;
  localparam int TAP_READ_FIRST = 3;
  localparam int TAP_READ_LAST = 41;
  localparam int TAP_WRITE_FIRST = 32;
  localparam int TAP_WRITE_LAST = 44;

  typedef logic [LANES_W-1:0] lanes_t;
  typedef logic [DELAY_POS_W-1:0] position_t;

  chan_t watch_channel;
  position_t watch_position;

  assign watch_channel  = chan_t'(i_watch_address >> DELAY_POS_W);
  assign watch_position = position_t'(i_watch_address);

  function automatic logic channel_kept(chan_t channel);
    return !WATCHED || channel == watch_channel;
  endfunction

  function automatic logic word_kept(chan_t channel, position_t position);
    return channel_kept(channel) && (!WATCHED || position == watch_position);
  endfunction

  function automatic int channel_index(chan_t channel);
    return WATCHED ? 0 : int'(channel);
  endfunction

  function automatic int position_index(position_t position);
    return WATCHED ? 0 : int'(position);
  endfunction

  // Settings as the specification latches them
  chan_mask_t enabled_r;
  chan_mask_t victim_r;
  chan_t source_r[NUM_CHANNELS];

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
        end else if (!enabled_r[channel]) begin
          victim_r[channel] <= i_cancel_enable[channel];
          source_r[channel] <= i_cancel_source[channel];
        end
      end
    end
  end

  // Arrival of a sample
  chan_t arrive_channel;
  chan_t arrive_source;
  logic arrive_victim;
  logic arrive_active;
  position_t write_position;
  position_t read_position;
  logic decision;

  assign arrive_channel = i_sample.channel;
  assign arrive_source = source_r[arrive_channel];
  assign arrive_victim = i_valid && victim_r[arrive_channel];
  assign arrive_active = arrive_source != arrive_channel && i_enable[arrive_source]
                         && !victim_r[arrive_source];
  assign write_position = position_t'(i_sample.period);
  assign read_position = position_t'(i_sample.period - READ_BACK);

  // Reference delay line, inputs of each victim since its enable
  lanes_t ref_word_r[REF_CHANNELS][REF_POSITIONS];
  logic ref_written_r[REF_CHANNELS][REF_POSITIONS];

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < REF_CHANNELS; channel++) begin
      for (int position = 0; position < REF_POSITIONS; position++) begin
        if (!i_rst_n || !i_enable[WATCHED ? watch_channel : chan_t'(channel)]) begin
          ref_written_r[channel][position] <= 1'b0;
        end else if (arrive_victim && word_kept(arrive_channel, write_position)
                     && channel_index(arrive_channel) == channel
                     && position_index(write_position) == position) begin
          ref_written_r[channel][position] <= 1'b1;
        end
      end
    end
    if (arrive_victim && word_kept(arrive_channel, write_position)) begin
      ref_word_r[channel_index(arrive_channel)][position_index(write_position)] <= i_sample.lane;
    end
  end

  // Per victim: computed since the enable, block passed, expected next output
  logic seen_r[REF_CHANNELS];
  logic passed_r[REF_CHANNELS];
  logic expect_valid_r[REF_CHANNELS];
  lanes_t expect_r[REF_CHANNELS];
  lanes_t read_back;

  assign read_back = ref_written_r[channel_index(arrive_channel)][position_index(read_position)]
                     ? ref_word_r[channel_index(arrive_channel)][position_index(read_position)]
                     : '0;
  assign decision = BLOCK_W'(i_sample.period + 1'b1) == '0 || !seen_r[channel_index(arrive_channel)];

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < REF_CHANNELS; channel++) begin
      if (!i_rst_n || !i_enable[WATCHED ? watch_channel : chan_t'(channel)]) begin
        seen_r[channel] <= 1'b0;
        passed_r[channel] <= 1'b0;
        expect_valid_r[channel] <= 1'b0;
      end else if (arrive_victim && channel_kept(arrive_channel)
                   && channel_index(arrive_channel) == channel) begin
        seen_r[channel] <= 1'b1;
        if (decision) begin
          passed_r[channel] <= !arrive_active;
        end
        expect_valid_r[channel] <= word_kept(arrive_channel, read_position);
        expect_r[channel] <= read_back;
      end
    end
  end

  // Last two computes, for the schedule of the RAM ports
  chan_t job_channel_r[2];
  chan_t job_source_r[2];
  logic job_active_r[2];
  logic job_kept_r[2];
  logic [AGE_W-1:0] job_age_r[2];

  always_ff @(posedge i_clk) begin
    for (int job = 0; job < 2; job++) begin
      if (!i_enable[job_channel_r[job]]) begin
        job_kept_r[job] <= 1'b0;
      end
      if (job_age_r[job] != AGE_MAX) begin
        job_age_r[job] <= job_age_r[job] + 1'b1;
      end
    end
    if (arrive_victim) begin
      job_channel_r[0] <= arrive_channel;
      job_source_r[0] <= arrive_source;
      job_active_r[0] <= arrive_active;
      job_kept_r[0] <= i_enable[arrive_channel];
      job_age_r[0] <= AGE_W'(1);
      job_channel_r[1] <= job_channel_r[0];
      job_source_r[1] <= job_source_r[0];
      job_active_r[1] <= job_active_r[0];
      job_kept_r[1] <= job_kept_r[0] && i_enable[job_channel_r[0]];
      job_age_r[1] <= job_age_r[0] == AGE_MAX ? AGE_MAX : job_age_r[0] + 1'b1;
    end
    if (!i_rst_n) begin
      job_age_r[0] <= AGE_MAX;
      job_age_r[1] <= AGE_MAX;
    end
  end

  function automatic logic taps_of(tap_address_t address, chan_t channel);
    return address >= TAP_ADDR_W'(channel * CANCEL_TAPS)
           && address < TAP_ADDR_W'(channel * CANCEL_TAPS + CANCEL_TAPS);
  endfunction

  function automatic logic in_schedule(int job, int first, int last);
    return job_age_r[job] >= AGE_W'(first) && job_age_r[job] <= AGE_W'(last);
  endfunction

  // Property expressions
  logic settings_ok;
  logic bypass_ok;
  logic first_zero_ok;
  logic passed_ok;
  logic delay_owner_ok;
  logic ring_owner_ok;
  logic tap_read_owner_ok;
  logic tap_write_owner_ok;
  logic passed_check;

  assign settings_ok = o_victim == victim_r;

  assign bypass_ok = o_valid == i_valid && (!i_valid || o_sample.channel == i_sample.channel
                     && o_sample.period == i_sample.period
                     && (victim_r[arrive_channel] || o_sample.lane == i_sample.lane));

  assign first_zero_ok = !arrive_victim || !channel_kept(arrive_channel)
                         || seen_r[channel_index(arrive_channel)] || o_sample.lane == '0;

  assign passed_check = arrive_victim && channel_kept(arrive_channel)
                        && seen_r[channel_index(arrive_channel)]
                        && passed_r[channel_index(arrive_channel)]
                        && expect_valid_r[channel_index(arrive_channel)];
  assign passed_ok = !passed_check || o_sample.lane == expect_r[channel_index(arrive_channel)];

  assign delay_owner_ok = (!i_delay_write && !i_delay_read)
                          || (job_age_r[0] == AGE_W'(1)
                          && (!i_delay_write || chan_t'(i_delay_write_address >> DELAY_POS_W) == job_channel_r[0])
                          && (!i_delay_read || chan_t'(i_delay_read_address >> DELAY_POS_W) == job_channel_r[0]));

  assign ring_owner_ok = !i_ring_read || (in_schedule(0, RING_FIRST, RING_LAST) && job_active_r[0]
                         && job_source_r[0] != job_channel_r[0]
                         && chan_t'(i_ring_read_address >> SLOT_W) == job_source_r[0]);

  assign tap_read_owner_ok = !i_tap_read
                             || (in_schedule(0, TAP_READ_FIRST, TAP_READ_LAST) && job_active_r[0]
                             && taps_of(i_tap_read_address, job_channel_r[0]))
                             || (in_schedule(1, TAP_READ_FIRST, TAP_READ_LAST) && job_active_r[1]
                             && taps_of(i_tap_read_address, job_channel_r[1]));

  assign tap_write_owner_ok = !i_tap_write
                              || (in_schedule(0, TAP_WRITE_FIRST, TAP_WRITE_LAST) && job_active_r[0]
                              && job_kept_r[0] && taps_of(i_tap_write_address, job_channel_r[0]))
                              || (in_schedule(1, TAP_WRITE_FIRST, TAP_WRITE_LAST) && job_active_r[1]
                              && job_kept_r[1] && taps_of(i_tap_write_address, job_channel_r[1]));

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      settings_latched_a : assert (settings_ok);
      bypass_a : assert (bypass_ok);
      first_output_zero_a : assert (first_zero_ok);
      passed_block_exact_a : assert (passed_ok);
      delay_owner_a : assert (delay_owner_ok);
      ring_owner_a : assert (ring_owner_ok);
      tap_read_owner_a : assert (tap_read_owner_ok);
      tap_write_owner_a : assert (tap_write_owner_ok);
      passed_block_c : cover (passed_check);
      ring_read_c : cover (i_ring_read);
      tap_write_overlap_c :
      cover (i_tap_write && job_age_r[0] <= AGE_W'(TAP_WRITE_LAST - BOUNDARY_MIN_SPACING));
    end
  end
`else
  settings_latched_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settings_ok)
  else $error("canceller check: victim flags %h, latched %h", o_victim, victim_r);

  bypass_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass_ok)
  else $error("canceller check: sample of channel %0d changed outside a victim", arrive_channel);

  first_output_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_zero_ok)
  else $error("canceller check: victim %0d output before its first compute", arrive_channel);

  passed_block_exact_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_ok)
  else $error("canceller check: passed block of victim %0d changed", arrive_channel);

  delay_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delay_owner_ok)
  else $error("canceller check: delay line used outside a compute's channel");

  ring_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_owner_ok)
  else $error("canceller check: ring read outside the compute's active source");

  tap_read_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_read_owner_ok)
  else $error("canceller check: taps read outside the compute's victim");

  tap_write_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_write_owner_ok)
  else $error("canceller check: taps written outside the compute's victim");

  passed_block_c :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) passed_check && expect_r[channel_index(
      arrive_channel
  )] != '0);
`endif

endmodule
