// Random driver for the DMA AXI path properties in simulation
module tb_lrx_dma_axi_formal;

  import lrx_pkg::*;
  import lrx_dma_pkg::*;

  localparam int CYCLES = 300000;
  localparam int MIN_BURSTS = 20000;
  localparam int MIN_FULL = 1000;

  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  logic                                            push;
  logic                                            push_final;
  burst_t                                          burst;
  chan_mask_t                                      header_ready;
  chan_mask_t                                      head_bank;
  slot_addr_t    [NUM_CHANNELS-1:0][NUM_BANKS-1:0] slot_addr;
  ring_index_t   [NUM_CHANNELS-1:0][NUM_BANKS-1:0] slot_index;
  logic          [  AXI_DATA_W-1:0]                buffer_data;
  logic          [  AXI_STRB_W-1:0]                buffer_strobe;
  entry_t                                          link_next;
  close_info_t                                     header_info;
  frame_header_t                                   header_fields;
  logic                                            awready;
  logic                                            wready;
  logic                                            bvalid;
  logic          [             1:0]                bresp;
  int                                              bursts;
  int                                              full;
  int                                              headers_out   [NUM_CHANNELS];

  lrx_dma_axi_formal u_props (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_push         (push),
      .i_push_final   (push_final),
      .i_burst        (burst),
      .i_header_ready (header_ready),
      .i_head_bank    (head_bank),
      .i_slot_addr    (slot_addr),
      .i_slot_index   (slot_index),
      .i_buffer_data  (buffer_data),
      .i_buffer_strobe(buffer_strobe),
      .i_link_next    (link_next),
      .i_header_info  (header_info),
      .i_header_fields(header_fields),
      .i_awready      (awready),
      .i_wready       (wready),
      .i_bvalid       (bvalid),
      .i_bresp        (bresp)
  );

  always #1 clk = ~clk;

  // Headers issued and not yet answered, so each header carries the ring
  // index its channel completes next
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) headers_out[channel] <= 0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        headers_out[channel] <= headers_out[channel]
            + int'(u_props.header_issue && u_props.header_channel == chan_t'(channel))
            - int'(u_props.response && u_props.u_response.head.header
                   && u_props.u_response.head.channel == chan_t'(channel));
      end
    end
  end

  // Bursts written in full, cycles with four bursts outstanding
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.w_fire && u_props.wlast) bursts <= bursts + 1;
      if (u_props.list_count_r == 4) full <= full + 1;
    end
  end

  initial begin
    bursts = 0;
    full = 0;
    push = 1'b0;
    push_final = 1'b0;
    burst = '0;
    header_ready = '0;
    head_bank = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      headers_out[channel] = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_addr[channel][bank]  = slot_addr_t'($urandom);
        slot_index[channel][bank] = '0;
      end
    end
    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Bursts of 1 to 17 beats inside the slot, sometimes an illegal one
      push = ($urandom % 3) == 0;
      push_final = ($urandom % 3) == 0;
      burst.channel = chan_t'($urandom);
      burst.bank = 1'($urandom);
      burst.first_entry = entry_t'($urandom);
      burst.beats = beat_count_t'(($urandom % 32 == 0) ? $urandom % 32 : 1 + $urandom % 17);
      burst.beat_offset = beat_index_t'($urandom % (SLOT_BEATS - 17 + 1));
      if ($urandom % 8 == 0) burst.beat_offset = beat_index_t'($urandom);
      // A record has one final burst at most
      if (u_props.u_issue.final_queued_r[burst.channel][burst.bank]) push_final = 1'b0;
      header_ready = ($urandom % 16 == 0) ? chan_mask_t'($urandom) : '0;
      head_bank = chan_mask_t'($urandom);
      slot_addr[$urandom%NUM_CHANNELS][$urandom%NUM_BANKS] = slot_addr_t'($urandom);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          slot_index[channel][bank] = u_props.done_index[channel]
              + ring_index_t'(headers_out[channel]);
        end
      end
      for (int index = 0; index < AXI_DATA_W; index += 32) begin
        buffer_data[index+:32] = $urandom;
      end
      buffer_strobe = AXI_STRB_W'($urandom);
      link_next = entry_t'($urandom);
      header_info = close_info_t'({$urandom, $urandom});
      header_fields = frame_header_t'({$urandom, $urandom, $urandom, $urandom, $urandom});

      // Slave with stall phases
      awready = ($urandom % 8) < ((cycle % 3000) < 1500 ? 7 : 2);
      wready = ($urandom % 8) < ((cycle % 2000) < 1000 ? 7 : 2);
      bvalid = ($urandom % 8) < ((cycle % 5000) < 2500 ? 6 : 1);
      bresp = 2'($urandom);
      rst_n = (cycle % 99999) != 50000;
    end
    if (bursts < MIN_BURSTS || full < MIN_FULL) begin
      $display("FAIL: %0d bursts written, %0d cycles with four outstanding", bursts, full);
      $fatal(1);
    end
    $display("bursts %0d, cycles with four outstanding %0d", bursts, full);
    $display("PASS");
    $finish;
  end

endmodule
