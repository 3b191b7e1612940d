// Symbol rings of the interference canceller. Every symbol the detector takes
// is written into its channel's ring at slot q[5:2] of its nominal position
// q = period - slip, one a cycle and never stalled, while the compute engine
// reads one slot a cycle on the second port. The slots are cleared when the
// channel's enable rises, not while it is low, so a disable never changes a
// compute already reading, and when the channel has had RING_AGE samples
// without a token. Each channel also keeps a toggle and the ready period of
// its newest burst-start token.

module lrx_canceller_ring
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  chan_mask_t  i_enable,
    input  chan_mask_t  i_restart,
    input  logic        i_sample_valid,
    input  chan_t       i_sample_channel,
    input  logic        i_symbol_valid,
    // Only the fields a ring entry keeps are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  symbol_t     i_symbol,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_read,
    input  chan_t       i_read_channel,
    input  slot_t       i_read_slot,
    output ring_entry_t o_read_entry,
    output logic        o_read_written,
    output chan_mask_t  o_start_toggle,
    output period_t     o_start_ready   [NUM_CHANNELS]
);

  localparam int AGE_W = $clog2(CANCEL_RING_AGE + 1);
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(CANCEL_RING_AGE);

  // Token register
  logic token_accept;
  logic token_valid_r;
  chan_t token_channel_r;
  logic token_start_r;
  ring_entry_t token_entry_r;
  slot_t token_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_valid_r <= 1'b0;
    end else begin
      token_valid_r <= token_accept;
    end
    token_channel_r <= i_symbol.channel;
    token_start_r <= i_symbol.burst_start;
    token_entry_r.position <= i_symbol.period - period_t'(i_symbol.slip);
    token_entry_r.ready <= i_symbol.ready;
    token_entry_r.squelch <= i_symbol.squelch;
    token_entry_r.lane <= i_symbol.lane;
  end

  assign token_accept = i_symbol_valid && i_enable[i_symbol.channel];
  assign token_slot   = token_entry_r.position[SLOT_LSB+:SLOT_W];

  // Samples of each channel since its last token
  logic [AGE_W-1:0] age_r[NUM_CHANNELS];
  chan_mask_t expire;

  // A token taken in the cycle of a sample of its channel counts before the
  // sample, which is the model's order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        age_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (token_accept && i_symbol.channel == chan_t'(channel)) begin
          age_r[channel] <= (i_sample_valid && i_sample_channel == chan_t'(channel))
                            ? AGE_W'(1) : '0;
        end else if (i_sample_valid && i_sample_channel == chan_t'(channel)
                     && age_r[channel] != AGE_LIMIT) begin
          age_r[channel] <= age_r[channel] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      expire[channel] = i_sample_valid && i_sample_channel == chan_t'(channel)
                        && age_r[channel] == AGE_LIMIT - 1'b1
                        && !(token_accept && i_symbol.channel == chan_t'(channel));
    end
  end

  // Entries
  logic token_write;
  logic [RING_ADDR_W-1:0] write_address;
  logic [RING_ADDR_W-1:0] read_address;
  logic [$bits(ring_entry_t)-1:0] read_word;

  assign token_write   = token_valid_r && i_enable[token_channel_r];
  assign write_address = {token_channel_r, token_slot};
  assign read_address  = {i_read_channel, i_read_slot};

  lrx_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH($bits(ring_entry_t))
  ) u_entries (
      .i_clk    (i_clk),
      .i_wr_en  (token_write),
      .i_wr_addr(write_address),
      .i_wr_data(token_entry_r),
      .i_rd_en  (i_read),
      .i_rd_addr(read_address),
      .o_rd_data(read_word)
  );

  assign o_read_entry = ring_entry_t'(read_word);

  // Written flags, read in the same cycle as the entry
  logic [CANCEL_SLOTS-1:0] written_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        written_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (i_restart[channel] || expire[channel]) begin
          written_r[channel] <= '0;
        end else if (token_write && token_channel_r == chan_t'(channel)) begin
          written_r[channel][token_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      o_read_written <= written_r[i_read_channel][i_read_slot];
    end
  end

  // Newest burst start of every channel
  chan_mask_t start_toggle_r;
  period_t start_ready_r[NUM_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_toggle_r <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        start_ready_r[channel] <= '0;
      end
    end else if (token_write && token_start_r) begin
      start_toggle_r[token_channel_r] <= !start_toggle_r[token_channel_r];
      start_ready_r[token_channel_r]  <= token_entry_r.ready;
    end
  end

  // The token in its write cycle shows already, so a compute decided in the
  // cycle after a sample sees every token taken up to that sample
  always_comb begin
    o_start_toggle = start_toggle_r;
    o_start_ready  = start_ready_r;
    if (token_write && token_start_r) begin
      o_start_toggle[token_channel_r] = !start_toggle_r[token_channel_r];
      o_start_ready[token_channel_r]  = token_entry_r.ready;
    end
  end

`ifndef SYNTHESIS
  // Shadow of the written entries, to check the read port against
  ring_entry_t shadow_r[NUM_CHANNELS][CANCEL_SLOTS];
  logic read_r;
  chan_t read_channel_r;
  slot_t read_slot_r;
  ring_entry_t expected_entry_r;
  logic expected_written_r;

  always_ff @(posedge i_clk) begin
    if (token_write) begin
      shadow_r[token_channel_r][token_slot] <= token_entry_r;
    end
    read_r <= i_rst_n && i_read;
    if (i_read) begin
      read_channel_r <= i_read_channel;
      read_slot_r <= i_read_slot;
      expected_entry_r <= shadow_r[i_read_channel][i_read_slot];
      expected_written_r <= written_r[i_read_channel][i_read_slot];
    end
  end

  // A written slot reads back the newest token written to it before the read
  read_entry_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_r && expected_written_r |-> o_read_entry == expected_entry_r)
  else
    $error(
        "lrx_canceller_ring: slot %0d of channel %0d read back a different entry",
        read_slot_r,
        read_channel_r
    );

  read_flag_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_r |-> o_read_written == expected_written_r)
  else $error("lrx_canceller_ring: written flag of the read slot changed under the read");

  // A rising enable starts the channel's ring empty
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_channel_check
    restart_clear_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_restart[channel] |=> written_r[channel] == '0)
    else $error("lrx_canceller_ring: channel %0d kept written slots over its enable", channel);
  end

  // Every accepted token lands in the slot of its nominal position
  token_slot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_write |=> written_r[$past(
      token_channel_r
  )][$past(
      token_slot
  )])
  else $error("lrx_canceller_ring: token left its slot unmarked");

  // A channel past the ring age has no written slot
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : gen_age_check
    aged_empty_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     age_r[channel] == AGE_LIMIT |-> written_r[channel] == '0)
    else $error("lrx_canceller_ring: channel %0d kept written slots past the ring age", channel);
  end

  cover_ring_expire :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  |expire && written_r[i_sample_channel] != '0);

  cover_start_token :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) token_write && token_start_r);
`endif

endmodule
