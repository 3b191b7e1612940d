// AXI write rules of the DMA address, data and response path (lrx_dma_issue,
// lrx_dma_write, lrx_dma_response) for any legal bursts, headers and slave
module lrx_dma_axi_formal
  import lrx_pkg::*;
  import lrx_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Bursts and records, as the token decisions present them
    input logic                                          i_push,
    input logic                                          i_push_final,
    input burst_t                                        i_burst,
    input chan_mask_t                                    i_header_ready,
    input chan_mask_t                                    i_head_bank,
    input slot_addr_t  [NUM_CHANNELS-1:0][NUM_BANKS-1:0] i_slot_addr,
    input ring_index_t [NUM_CHANNELS-1:0][NUM_BANKS-1:0] i_slot_index,

    // Buffer and header contents
    input logic          [AXI_DATA_W-1:0] i_buffer_data,
    input logic          [AXI_STRB_W-1:0] i_buffer_strobe,
    input entry_t                         i_link_next,
    input close_info_t                    i_header_info,
    input frame_header_t                  i_header_fields,

    // AXI slave
    input logic       i_awready,
    input logic       i_wready,
    input logic       i_bvalid,
    input logic [1:0] i_bresp
);

  localparam int OUTSTANDING = AXI_MAX_OUTSTANDING;
  localparam int LIST_W = $clog2(OUTSTANDING + 2);

  // Legal pushes: a burst of 1 to 17 beats inside its slot, never into a full
  // queue
  logic mid_full;
  logic final_full;
  logic push_mid;
  logic push_final;
  logic burst_ok;

  assign burst_ok = i_burst.beats != '0 && i_burst.beats <= beat_count_t'(AXI_MAX_BEATS)
      && 32'(i_burst.beat_offset) + 32'(i_burst.beats) <= SLOT_BEATS;
  assign push_final = i_push && i_push_final && burst_ok && !final_full;
  assign push_mid = i_push && !i_push_final && burst_ok && !mid_full;

  // Path under proof
  logic                        header_issue;
  chan_t                       header_channel;
  logic                        response;
  logic                        job_valid;
  write_job_t                  job;
  logic                        issue_idle;
  logic       [  AXI_ID_W-1:0] awid;
  logic       [AXI_ADDR_W-1:0] awaddr;
  logic       [           7:0] awlen;
  logic       [           2:0] awsize;
  logic       [           1:0] awburst;
  logic                        awlock;
  logic       [           3:0] awcache;
  logic       [           2:0] awprot;
  logic       [           3:0] awqos;
  logic                        awvalid;
  logic       [AXI_DATA_W-1:0] wdata;
  logic       [AXI_STRB_W-1:0] wstrb;
  logic                        wlast;
  logic                        wvalid;
  logic                        bvalid;
  logic                        bready;

  lrx_dma_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push_mid      (push_mid),
      .i_push_final    (push_final),
      .i_burst         (i_burst),
      .o_mid_full      (mid_full),
      .o_final_full    (final_full),
      .i_header_ready  (i_header_ready),
      .i_head_bank     (i_head_bank),
      .i_slot_addr     (i_slot_addr),
      .i_slot_index    (i_slot_index),
      .o_header_issue  (header_issue),
      .o_header_channel(header_channel),
      .i_response      (response),
      .o_awid          (awid),
      .o_awaddr        (awaddr),
      .o_awlen         (awlen),
      .o_awsize        (awsize),
      .o_awburst       (awburst),
      .o_awlock        (awlock),
      .o_awcache       (awcache),
      .o_awprot        (awprot),
      .o_awqos         (awqos),
      .o_awvalid       (awvalid),
      .i_awready       (i_awready),
      .o_job_valid     (job_valid),
      .o_job           (job),
      .o_idle          (issue_idle)
  );

  logic   buffer_read;
  entry_t buffer_entry;
  logic   header_read;
  chan_t  header_read_channel;
  logic   header_read_bank;
  logic   write_idle;

  lrx_dma_write u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (job_valid),
      .i_job           (job),
      .o_buffer_read   (buffer_read),
      .o_buffer_entry  (buffer_entry),
      .i_buffer_data   (i_buffer_data),
      .i_buffer_strobe (i_buffer_strobe),
      .i_link_next     (i_link_next),
      .o_header_read   (header_read),
      .o_header_channel(header_read_channel),
      .o_header_bank   (header_read_bank),
      .i_header_info   (i_header_info),
      .i_header_fields (i_header_fields),
      .o_wdata         (wdata),
      .o_wstrb         (wstrb),
      .o_wlast         (wlast),
      .o_wvalid        (wvalid),
      .i_wready        (i_wready),
      .o_idle          (write_idle)
  );

  logic                           data_response;
  chan_t                          data_channel;
  logic                           data_bank;
  logic                           data_error;
  ring_index_t [NUM_CHANNELS-1:0] done_index;
  logic                           header_error;
  chan_t                          header_error_channel;
  ring_index_t                    header_error_index;
  logic        [RECORD_SEQ_W-1:0] header_error_sequence;
  logic                           irq_records;
  chan_event_t                    bus_error;
  chan_event_t                    record_done;
  logic                           response_idle;

  lrx_dma_response u_response (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_irq_count            ('0),
      .i_irq_timeout          ('0),
      .i_header_error_clear   (1'b0),
      .i_ring_reset           ('0),
      .i_job_valid            (job_valid),
      .i_job                  (job),
      .i_bresp                (i_bresp),
      .i_bvalid               (bvalid),
      .o_bready               (bready),
      .o_response             (response),
      .o_data_response        (data_response),
      .o_data_channel         (data_channel),
      .o_data_bank            (data_bank),
      .o_data_error           (data_error),
      .o_done_index           (done_index),
      .o_header_error         (header_error),
      .o_header_error_channel (header_error_channel),
      .o_header_error_index   (header_error_index),
      .o_header_error_sequence(header_error_sequence),
      .o_irq_records          (irq_records),
      .o_bus_error            (bus_error),
      .o_record_done          (record_done),
      .o_idle                 (response_idle)
  );

  // AXI slave: a response only for a burst whose address and last beat have
  // both been taken in an earlier cycle
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [LIST_W-1:0] list_count_r;
  logic [LIST_W-1:0] data_owed_r;
  logic [LIST_W-1:0] responses_owed_r;
  logic [7:0] list_len_r[OUTSTANDING];
  logic [1:0] list_tail_r;
  logic [1:0] data_head_r;
  logic [4:0] beat_r;

  assign bvalid  = i_bvalid && responses_owed_r != '0;
  assign aw_fire = awvalid && i_awready;
  assign w_fire  = wvalid && i_wready;
  assign b_fire  = bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_count_r     <= '0;
      data_owed_r      <= '0;
      responses_owed_r <= '0;
      list_tail_r      <= '0;
      data_head_r      <= '0;
      beat_r           <= '0;
    end else begin
      list_count_r <= list_count_r + LIST_W'(aw_fire) - LIST_W'(b_fire);
      data_owed_r <= data_owed_r + LIST_W'(aw_fire) - LIST_W'(w_fire && wlast);
      responses_owed_r <= responses_owed_r + LIST_W'(w_fire && wlast) - LIST_W'(b_fire);
      if (aw_fire) begin
        list_len_r[list_tail_r] <= awlen;
        list_tail_r <= list_tail_r + 1'b1;
      end
      if (w_fire) begin
        if (wlast) begin
          beat_r <= '0;
          data_head_r <= data_head_r + 1'b1;
        end else begin
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  logic aw_shape_ok;
  logic wlast_right;

  assign aw_shape_ok = awlen < 8'(AXI_MAX_BEATS) && awaddr[3:0] == '0 && awsize == 3'd4
      && awburst == 2'd1 && 12'(awaddr[SLOT_OFFSET_W-1:0]) + 12'(awlen) * 12'd16 + 12'd16
      <= 12'(SLOT_BYTES);
  assign wlast_right = wlast == (8'(beat_r) == list_len_r[data_head_r]);

  // Payloads held under a stall
  logic aw_stall_r;
  logic w_stall_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [7:0] awlen_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic [AXI_STRB_W-1:0] wstrb_r;
  logic wlast_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_stall_r <= 1'b0;
      w_stall_r  <= 1'b0;
    end else begin
      aw_stall_r <= awvalid && !i_awready;
      w_stall_r  <= wvalid && !i_wready;
    end
    awaddr_r <= awaddr;
    awlen_r  <= awlen;
    wdata_r  <= wdata;
    wstrb_r  <= wstrb;
    wlast_r  <= wlast;
  end

  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
  end

`ifdef FORMAL
  initial past_valid_r = 1'b0;

  // Start in reset
  always_comb begin
    if (!past_valid_r) assume (!i_rst_n);
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      assert (32'(list_count_r) + 32'(awvalid) <= OUTSTANDING);
      if (awvalid) assert (aw_shape_ok);
      if (wvalid) assert (data_owed_r != '0);
      if (w_fire) assert (wlast_right);
      if (aw_stall_r) assert (awvalid && awaddr == awaddr_r && awlen == awlen_r);
      if (w_stall_r) assert (wvalid && wdata == wdata_r && wstrb == wstrb_r && wlast == wlast_r);
      assert (bready);
    end
  end

  // Reachability: four outstanding, a 17-beat burst ending, a stalled W beat
  always_comb begin
    if (past_valid_r && i_rst_n) begin
      cover (list_count_r == LIST_W'(OUTSTANDING));
      cover (w_fire && wlast && beat_r == 5'(AXI_MAX_BEATS - 1));
      cover (w_stall_r && w_fire && wlast);
    end
  end

  // Strengthening for induction. The response list and the write queue take
  // the same jobs as our list, at the same places, and the beats between the
  // write queue and W sit in the read stage and the output queue.
  localparam int OUTPUT_DEPTH = 2;
  localparam int PIPE = OUTPUT_DEPTH + 1;

  function automatic logic shape_ok(input burst_t burst);
    return burst.beats != '0 && burst.beats <= beat_count_t'(AXI_MAX_BEATS)
        && 32'(burst.beat_offset) + 32'(burst.beats) <= SLOT_BEATS;
  endfunction

  function automatic logic job_ok(input write_job_t job);
    return job.beats != '0 && job.beats <= beat_count_t'(AXI_MAX_BEATS);
  endfunction

  logic [OUTSTANDING-1:0] list_live;
  logic [OUTSTANDING-1:0] write_live;
  logic [LIST_W-1:0] write_count;
  logic [LIST_W-1:0] pipe_lasts;
  logic [1:0] pipe_beats;
  logic [PIPE-1:0] pipe_last;
  logic [OUTSTANDING-1:0][4:0] burst_beats;

  assign write_count = LIST_W'(u_write.u_job_queue.count_r);
  assign pipe_beats  = 2'(u_write.u_output_queue.count_r) + 2'(u_write.inflight_valid_r);

  // Beats on their way to W, oldest first
  always_comb begin
    for (int j = 0; j < PIPE; j++) begin
      pipe_last[j] = 1'b0;
    end
    for (int j = 0; j < OUTPUT_DEPTH; j++) begin
      if (j < int'(u_write.u_output_queue.count_r)) begin
        pipe_last[j] = u_write.u_output_queue.mem[1'(u_write.u_output_queue.rd_ptr_r+1'(j))][0];
      end
    end
    if (u_write.inflight_valid_r) begin
      pipe_last[u_write.u_output_queue.count_r] = u_write.inflight_last_r;
    end
    pipe_lasts = '0;
    for (int j = 0; j < PIPE; j++) begin
      if (j < int'(pipe_beats)) pipe_lasts = pipe_lasts + LIST_W'(pipe_last[j]);
    end
    for (int i = 0; i < OUTSTANDING; i++) begin
      burst_beats[i] = 5'(list_len_r[2'(data_head_r+2'(i))]) + 5'd1;
    end
  end

  // Place of each stream beat after the W head: burst and beat within it
  logic [PIPE:0][2:0] place_burst;
  logic [PIPE:0][4:0] place_beat;

  always_comb begin
    for (int j = 0; j <= PIPE; j++) begin
      place_burst[j] = '0;
      place_beat[j]  = beat_r + 5'(j);
      for (int i = 0; i < OUTSTANDING - 1; i++) begin
        if (place_burst[j] == 3'(i) && place_beat[j] >= burst_beats[i]) begin
          place_beat[j]  = place_beat[j] - burst_beats[i];
          place_burst[j] = place_burst[j] + 1'b1;
        end
      end
    end
  end

  write_job_t [OUTSTANDING-1:0] listed_job;

  for (genvar k = 0; k < OUTSTANDING; k++) begin : g_list_live
    assign listed_job[k] = u_response.u_outstanding.mem[k];
    assign list_live[k]  = LIST_W'(2'(2'(k) - 2'(list_tail_r - 2'(list_count_r)))) < list_count_r;
    assign write_live[k] = LIST_W'(2'(2'(k) - 2'(list_tail_r - 2'(write_count)))) < write_count;
  end

  always_comb begin
    if (past_valid_r && i_rst_n) begin
      // Counts and pointers
      assert (u_issue.outstanding_r == OUTSTANDING_W'(list_count_r) + OUTSTANDING_W'(awvalid));
      assert (list_count_r <= LIST_W'(OUTSTANDING));
      assert (data_owed_r <= LIST_W'(OUTSTANDING) && responses_owed_r <= LIST_W'(OUTSTANDING));
      assert ((LIST_W + 1)'(list_count_r) == (LIST_W + 1)'(data_owed_r) + (LIST_W + 1)'(responses_owed_r));
      assert (write_count <= data_owed_r);
      assert (LIST_W'(u_response.u_outstanding.count_r) == list_count_r);
      assert (u_response.u_outstanding.wr_ptr_r == list_tail_r);
      assert (u_write.u_job_queue.wr_ptr_r == list_tail_r);
      assert (2'(u_response.u_outstanding.wr_ptr_r - u_response.u_outstanding.rd_ptr_r)
              == 2'(list_count_r));
      assert (2'(u_write.u_job_queue.wr_ptr_r - u_write.u_job_queue.rd_ptr_r) == 2'(write_count));
      assert (u_write.u_output_queue.count_r <= 2'(OUTPUT_DEPTH));
      assert (1'(u_write.u_output_queue.wr_ptr_r - u_write.u_output_queue.rd_ptr_r)
              == 1'(u_write.u_output_queue.count_r));
      assert ((LIST_W + 1)'(data_owed_r) == (LIST_W + 1)'(write_count) + (LIST_W + 1)'(pipe_lasts));
      assert (data_head_r == 2'(list_tail_r - 2'(data_owed_r)));

      // Queued and issued bursts have a legal shape
      if (awvalid) begin
        assert (u_issue.job_r.beats != '0 && u_issue.job_r.beats <= beat_count_t'(AXI_MAX_BEATS));
        assert (awlen == 8'(u_issue.job_r.beats - 1'b1));
      end
      for (int k = 0; k < MID_QUEUE_DEPTH; k++) begin
        if (3'(3'(k) - u_issue.u_mid_queue.rd_ptr_r) < 3'(u_issue.u_mid_queue.count_r)
            || u_issue.u_mid_queue.count_r == 4'(MID_QUEUE_DEPTH)) begin
          assert (shape_ok(burst_t'(u_issue.u_mid_queue.mem[k])));
        end
      end
      for (int k = 0; k < FINAL_QUEUE_DEPTH; k++) begin
        if (5'(5'(k) - u_issue.u_final_queue.rd_ptr_r) < 5'(u_issue.u_final_queue.count_r)
            || u_issue.u_final_queue.count_r == 6'(FINAL_QUEUE_DEPTH)) begin
          assert (shape_ok(burst_t'(u_issue.u_final_queue.mem[k])));
        end
      end
      assert (u_issue.u_mid_queue.count_r <= 4'(MID_QUEUE_DEPTH));
      assert (u_issue.u_final_queue.count_r <= 6'(FINAL_QUEUE_DEPTH));
      assert (3'(u_issue.u_mid_queue.wr_ptr_r - u_issue.u_mid_queue.rd_ptr_r)
              == 3'(u_issue.u_mid_queue.count_r));
      assert (5'(u_issue.u_final_queue.wr_ptr_r - u_issue.u_final_queue.rd_ptr_r)
              == 5'(u_issue.u_final_queue.count_r));

      // Listed jobs: same job in both queues, its length in our list
      for (int k = 0; k < OUTSTANDING; k++) begin
        if (list_live[k]) begin
          assert (job_ok(listed_job[k]));
          assert (list_len_r[k] == 8'(listed_job[k].beats - 1'b1));
        end
        if (write_live[k]) begin
          assert (u_write.u_job_queue.mem[k] == u_response.u_outstanding.mem[k]);
        end
      end

      // Beats in flight carry WLAST where their burst ends, and the read
      // stage continues the stream
      if (data_owed_r == '0)
        assert (beat_r == '0);
        else assert (beat_r < burst_beats[0]);
      for (int j = 0; j < PIPE; j++) begin
        if (j < int'(pipe_beats)) begin
          assert (LIST_W'(place_burst[j]) < data_owed_r);
          assert (pipe_last[j] == (place_beat[j] == burst_beats[place_burst[j]] - 1'b1));
        end
      end
      if (write_count != '0) begin
        assert (LIST_W'(place_burst[pipe_beats]) == data_owed_r - write_count);
        assert (place_beat[pipe_beats] == 5'(u_write.beat_r));
      end else begin
        assert (u_write.beat_r == '0);
        assert (pipe_beats == '0 || pipe_last[pipe_beats-1]);
      end
      assert (pipe_beats <= 2'(OUTPUT_DEPTH));
    end
  end
`else
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(list_count_r) + 32'(awvalid) <= OUTSTANDING)
  else $error("more than %0d bursts outstanding", OUTSTANDING);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awvalid |-> aw_shape_ok)
  else $error("burst at %h of length %0d has the wrong shape", awaddr, awlen);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wvalid |-> data_owed_r != '0)
  else $error("write data ahead of its address");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> wlast_right)
  else
    $error(
        "WLAST %0d on beat %0d of a burst of length %0d", wlast, beat_r, list_len_r[data_head_r]
    );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_stall_r |-> awvalid && awaddr == awaddr_r && awlen == awlen_r)
  else $error("AW changed under a stall");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_stall_r |-> wvalid && wdata == wdata_r && wstrb == wstrb_r && wlast == wlast_r)
  else $error("W changed under a stall");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bready)
  else $error("BREADY low out of reset");
`endif

endmodule
