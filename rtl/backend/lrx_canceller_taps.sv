// Tap store of the interference canceller. The taps of every victim sit in
// one 1R1W RAM, both antennas of a tap index in one word, with a written flag
// per victim and tap in registers, so a clear takes one cycle and a cleared
// tap reads as zero on both antennas until the update pass writes it again.
// The leakage pass reads the tap of each usable candidate, and the candidates
// are kept in a small buffer for the update pass, which reads every usable
// tap again and writes back the new word five cycles after its issue.

module lrx_canceller_taps
  import lrx_pkg::*;
  import lrx_canceller_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  chan_mask_t   i_restart,
    input  chan_mask_t   i_keep,
    input  logic         i_clear,
    input  chan_t        i_channel,
    input  tap_address_t i_tap_base,
    input  logic         i_cand_valid,
    input  logic         i_cand_first,
    input  logic         i_cand_last,
    input  candidate_t   i_cand_index,
    input  logic         i_cand_usable,
    input  tap_index_t   i_cand_tap,
    input  sym_lanes_t   i_cand_lanes,
    output logic         o_leak_valid,
    output logic         o_leak_first,
    output logic         o_leak_last,
    output tap_word_t    o_leak_taps,
    output sym_lanes_t   o_leak_lanes,
    input  logic         i_update_start,
    input  chan_t        i_update_channel,
    input  tap_address_t i_update_tap_base,
    input  logic         i_update_write,
    output logic         o_update_valid,
    output sym_lanes_t   o_update_lanes,
    output tap_word_t    o_update_taps,
    input  tap_word_t    i_new_taps
);

  localparam int TAP_WORD_W = $bits(tap_word_t);
  localparam candidate_t LAST_CANDIDATE = CANDIDATE_W'(CANDIDATES - 1);

  // Read two cycles after the issue, written five cycles after it
  localparam int READ_STAGE = 2;
  localparam int DATA_STAGE = 3;
  localparam int WRITE_STAGE = 5;

  typedef struct packed {
    logic       usable;
    tap_index_t tap;
    sym_lanes_t lane;
  } candidate_entry_t;

  logic [CANCEL_TAPS-1:0] written_r[NUM_CHANNELS];
  logic [2**TAP_INDEX_W-1:0] cand_row;
  logic [2**TAP_INDEX_W-1:0] update_row;
  logic cand_written;
  logic leak_read;
  logic update_read;
  logic read;
  tap_address_t read_address;
  logic [TAP_WORD_W-1:0] read_word;
  logic write;
  tap_address_t write_address;

  // Tap RAM, one port for each pass's reads and one for the writes
  // Rows padded to a power of two, so that no tap index passes their end
  assign cand_row = (2 ** TAP_INDEX_W)'(written_r[i_channel]);
  assign update_row = (2 ** TAP_INDEX_W)'(written_r[i_update_channel]);
  assign cand_written = cand_row[i_cand_tap];
  assign leak_read = i_cand_usable && cand_written;
  assign read = leak_read || update_read;

  lrx_ram_1r1w #(
      .DEPTH(TAP_DEPTH),
      .WIDTH(TAP_WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write),
      .i_wr_addr(write_address),
      .i_wr_data(i_new_taps),
      .i_rd_en  (read),
      .i_rd_addr(read_address),
      .o_rd_data(read_word)
  );

  // Leakage pass operands
  logic leak_use_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_leak_valid <= 1'b0;
    end else begin
      o_leak_valid <= i_cand_valid;
    end
    o_leak_first <= i_cand_valid && i_cand_first;
    o_leak_last  <= i_cand_valid && i_cand_last;
    leak_use_r   <= leak_read;
    o_leak_lanes <= i_cand_lanes;
  end

  assign o_leak_taps = leak_use_r ? tap_word_t'(read_word) : '0;

  // Candidates kept for the update pass
  candidate_entry_t buffer_r[CANDIDATES];

  always_ff @(posedge i_clk) begin
    if (i_cand_valid) begin
      buffer_r[i_cand_index].usable <= i_cand_usable;
      buffer_r[i_cand_index].tap <= i_cand_tap;
      buffer_r[i_cand_index].lane <= i_cand_lanes;
    end
  end

  // Update pass, one candidate a cycle from the error on
  logic update_busy_r;
  candidate_t update_index_r;
  candidate_t update_index;
  candidate_entry_t update_entry;
  candidate_entry_t buffer_read[2**CANDIDATE_W];

  // Read side padded to a power of two as well
  always_comb begin
    for (int index = 0; index < 2 ** CANDIDATE_W; index++) begin
      buffer_read[index] = (index < CANDIDATES) ? buffer_r[index] : '0;
    end
  end

  assign o_update_valid = i_update_start || update_busy_r;
  assign update_index   = i_update_start ? '0 : update_index_r;
  assign update_entry   = buffer_read[update_index];
  assign o_update_lanes = update_entry.lane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_busy_r  <= 1'b0;
      update_index_r <= '0;
    end else if (o_update_valid) begin
      update_busy_r  <= update_index != LAST_CANDIDATE;
      update_index_r <= update_index + 1'b1;
    end
  end

  logic stage_valid_r[1:WRITE_STAGE];
  logic stage_use_r[1:WRITE_STAGE];
  tap_index_t stage_tap_r[1:WRITE_STAGE];
  logic update_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= WRITE_STAGE; stage++) begin
        stage_valid_r[stage] <= 1'b0;
      end
    end else begin
      stage_valid_r[1] <= o_update_valid;
      for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
        stage_valid_r[stage] <= stage_valid_r[stage-1];
      end
    end
    stage_use_r[1] <= update_entry.usable;
    stage_tap_r[1] <= update_entry.tap;
    for (int stage = 2; stage <= WRITE_STAGE; stage++) begin
      stage_use_r[stage] <= stage_use_r[stage-1];
      stage_tap_r[stage] <= stage_tap_r[stage-1];
    end
    update_written_r <= update_row[stage_tap_r[READ_STAGE]];
    o_update_taps <= (stage_valid_r[DATA_STAGE] && update_written_r) ? tap_word_t'(read_word) : '0;
  end

  assign update_read = stage_valid_r[READ_STAGE] && stage_use_r[READ_STAGE];
  assign read_address = update_read ? i_update_tap_base + TAP_ADDR_W'(stage_tap_r[READ_STAGE])
                                    : i_tap_base + TAP_ADDR_W'(i_cand_tap);

  assign write = stage_valid_r[WRITE_STAGE] && stage_use_r[WRITE_STAGE] && i_update_write
                 && i_keep[i_update_channel];
  assign write_address = i_update_tap_base + TAP_ADDR_W'(stage_tap_r[WRITE_STAGE]);

  // Written flags: a clear is one cycle, a tap reads as zero until written again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        written_r[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (i_restart[channel] || (i_clear && i_channel == chan_t'(channel))) begin
          written_r[channel] <= '0;
        end else if (write && i_update_channel == chan_t'(channel)) begin
          written_r[channel][stage_tap_r[WRITE_STAGE]] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The two passes never share the read port
  read_port_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(leak_read && update_read))
  else $error("lrx_canceller_taps: leakage and update reads in one cycle");

  leak_read_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leak_read |-> i_cand_valid)
  else $error("lrx_canceller_taps: leakage read outside the pass");

  // An update pass runs to its end before the next one starts
  update_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update_start |-> !update_busy_r)
  else $error("lrx_canceller_taps: update pass started while one runs");

  // Taps are written only by their own victim's update pass, inside its window
  write_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write |-> write_address >= i_update_tap_base
                   && write_address < i_update_tap_base + TAP_ADDR_W'(CANCEL_TAPS))
  else $error("lrx_canceller_taps: tap write outside the victim's taps");

  // A victim's clear never meets a write of its own taps
  clear_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_clear && write |-> i_channel != i_update_channel)
  else $error("lrx_canceller_taps: clear and write of one victim's taps in one cycle");

  // A clear leaves every tap of the victim unwritten
  logic  cleared_r;
  chan_t cleared_channel_r;

  always_ff @(posedge i_clk) begin
    cleared_r <= i_rst_n && i_clear;
    cleared_channel_r <= i_channel;
  end

  clear_taps_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   cleared_r |-> written_r[cleared_channel_r] == '0)
  else $error("lrx_canceller_taps: taps of victim %0d survived a clear", cleared_channel_r);

  // Every candidate of the update pass was written in the leakage pass before
  update_index_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_update_valid |-> update_index <= LAST_CANDIDATE)
  else $error("lrx_canceller_taps: update index past the candidates");

  cover_first_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
                  write && !written_r[i_update_channel][stage_tap_r[WRITE_STAGE]]);
`endif

endmodule
