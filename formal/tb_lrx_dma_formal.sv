// Random driver for the DMA ring and AXI properties in simulation
module tb_lrx_dma_formal;

  import lrx_pkg::*;

  localparam int CYCLES = 400000;
  localparam int MIN_RECORDS = 2000;
  localparam int MIN_RING_WRITES = 10;
  localparam int MIN_WRAPPED = 50;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic                                  enable;
  logic                                  ring_write;
  chan_t                                 ring_channel;
  logic          [NUM_CHANNELS-1:0][8:0] ring_high;
  logic          [NUM_CHANNELS-1:0][7:0] ring_low;
  logic          [NUM_CHANNELS-1:0][3:0] ring_size;
  logic                                  free_write;
  chan_t                                 free_channel;
  ring_index_t                           free_value;
  logic                                  valid;
  record_token_t                         token;
  logic                                  awready;
  logic                                  wready;
  logic                                  bvalid;
  logic          [             1:0]      bresp;
  int                                    records;
  int                                    ring_writes;
  int                                    wrapped;

  lrx_dma_formal #(
      .HOST_SETTLE(3)
  ) u_props (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_enable            (enable),
      .i_ring_write        (ring_write),
      .i_ring_channel      (ring_channel),
      .i_ring_high         (ring_high),
      .i_ring_low          (ring_low),
      .i_ring_size         (ring_size),
      .i_free_write        (free_write),
      .i_free_channel      (free_channel),
      .i_free_value        (free_value),
      .i_irq_count         (8'd3),
      .i_irq_timeout       (24'd100),
      .i_header_error_clear(1'b0),
      .i_valid             (valid),
      .i_token             (token),
      .i_awready           (awready),
      .i_wready            (wready),
      .i_bvalid            (bvalid),
      .i_bresp             (bresp),
      .i_bid               ('0)
  );

  always #1 clk = ~clk;

  // Completed records, ring writes taken and slots used a second time
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.record_done.valid) records <= records + 1;
      if (u_props.ring_write) ring_writes <= ring_writes + 1;
      if (u_props.awvalid && u_props.awready
          && u_props.alloc_index[u_props.awaddr[22:19]] > ring_index_t'(u_props.ring_slots(
              u_props.size_r[u_props.awaddr[22:19]]
          ))) begin
        wrapped <= wrapped + 1;
      end
    end
  end

  // Next token: mostly legal, from the source state the harness keeps
  task automatic next_token();
    chan_t channel;
    logic [6:0] beat;
    channel = chan_t'(($urandom % 4 != 0) ? $urandom % 4 : $urandom);
    for (int index = 0; index < $bits(record_token_t); index += 32) begin
      token[index+:32] = $urandom;
    end
    token.offset[3:0] = '0;
    token.channel = channel;
    if (u_props.in_burst_r && ($urandom % 8 != 0)) begin
      token.kind = RECORD_DATA;
      token.channel = u_props.burst_channel_r;
      token.burst_first = 1'b0;
      token.offset[10:4] = u_props.next_beat_r;
      token.burst_last = ($urandom % 6 == 0) || u_props.burst_beats_r == 5'd16
          || u_props.next_beat_r == 7'h7F;
    end else begin
      unique case (u_props.source_r[channel])
        2'd0: token.kind = RECORD_OPEN;
        2'd1: begin
          token.kind = ($urandom % 5 == 0) ? RECORD_CLOSE : RECORD_DATA;
          beat = 7'(2 + $urandom % 120);
          token.offset[10:4] = beat;
          token.burst_first = 1'b1;
          token.burst_last = ($urandom % 4 == 0) || beat == 7'h7F;
        end
        default: token.kind = RECORD_CLOSE;
      endcase
    end
    token.final_codeword = ($urandom % 4 == 0);
  endtask

  initial begin
    records = 0;
    ring_writes = 0;
    wrapped = 0;
    enable = 1'b0;
    ring_write = 1'b0;
    free_write = 1'b0;
    valid = 1'b0;
    token = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = '0;
    ring_channel = '0;
    free_channel = '0;
    free_value = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      ring_high[channel] = 9'($urandom);
      ring_low[channel]  = 8'($urandom);
      ring_size[channel] = 4'($urandom % 4);
    end
    // Reset is released at a falling edge, away from the sampling edge
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // Host: disabled now and then, rings rewritten while disabled
      enable = (cycle % 40000) < 36000;
      ring_channel = chan_t'($urandom % 4);
      ring_write = !enable && ($urandom % 64 == 0);
      ring_size[ring_channel] = 4'($urandom % 10);
      ring_high[ring_channel] = 9'($urandom);
      ring_low[ring_channel] = 8'($urandom);
      free_channel = chan_t'(($urandom % 4 != 0) ? $urandom % 4 : $urandom);
      free_write = ($urandom % 4 == 0);
      free_value = ($urandom % 2 == 0) ? u_props.done_index[free_channel]
          : u_props.free_r[free_channel] + 1'b1;

      // Token source
      valid = ($urandom % 4 != 0);
      next_token();

      // Slave with stall phases
      awready = ($urandom % 8) < ((cycle % 3000) < 1500 ? 7 : 2);
      wready  = ($urandom % 8) < ((cycle % 2000) < 1000 ? 7 : 3);
      bvalid  = ($urandom % 4) != 0;
      bresp   = 2'($urandom % 8 == 0 ? 2 : 0);
      rst_n   = (cycle % 199999) != 100000;
    end
    if (records < MIN_RECORDS || ring_writes < MIN_RING_WRITES || wrapped < MIN_WRAPPED) begin
      $display("FAIL: %0d records, %0d ring writes, %0d writes past the first ring pass", records,
               ring_writes, wrapped);
      $fatal(1);
    end
    $display("records %0d, ring writes %0d, writes past the first ring pass %0d", records,
             ring_writes, wrapped);
    $display("PASS");
    $finish;
  end

endmodule
