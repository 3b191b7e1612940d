// Bypass and isolation checks in the canceller's unit testbench
bind lrx_canceller lrx_canceller_check #(
    .WATCHED(1'b0)
) u_check (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_enable             (i_enable),
    .i_cancel_enable      (i_cancel_enable),
    .i_cancel_source      (i_cancel_source),
    .i_valid              (i_valid),
    .i_sample             (i_sample),
    .o_valid              (o_valid),
    .o_sample             (o_sample),
    .o_victim             (o_victim),
    .i_delay_write        (u_delay.i_wr_en),
    .i_delay_write_address(u_delay.i_wr_addr),
    .i_delay_read         (u_delay.i_rd_en),
    .i_delay_read_address (u_delay.i_rd_addr),
    .i_ring_read          (u_ring.u_entries.i_rd_en),
    .i_ring_read_address  (u_ring.u_entries.i_rd_addr),
    .i_tap_read           (u_taps.u_ram.i_rd_en),
    .i_tap_read_address   (u_taps.u_ram.i_rd_addr),
    .i_tap_write          (u_taps.u_ram.i_wr_en),
    .i_tap_write_address  (u_taps.u_ram.i_wr_addr),
    .i_watch_address      ('0)
);
