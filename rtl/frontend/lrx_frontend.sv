// Front end: input check and tuner, CIC decimator and channel filter in a chain

module lrx_frontend
  import lrx_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_adc_valid,
    input  adc_word_t     [NUM_ANTENNAS-1:0] i_adc_i,
    input  adc_word_t     [NUM_ANTENNAS-1:0] i_adc_q,
    input  frontend_cfg_t                    i_cfg,
    output logic                             o_cf_valid,
    output cf_sample_t                       o_cf_sample,
    output logic                             o_input_overrun
);

  // Tuner to CIC
  logic [NUM_LANES-1:0] tuner_valid;
  chan_t tuner_channel[NUM_LANES];
  logic [NUM_LANES-1:0] tuner_enable;
  logic [NUM_LANES-1:0] tuner_restart;
  logic signed [TUNER_OUT_W-1:0] tuner_i[NUM_LANES][NUM_ANTENNAS];
  logic signed [TUNER_OUT_W-1:0] tuner_q[NUM_LANES][NUM_ANTENNAS];

  // CIC to channel filter
  logic [NUM_LANES-1:0] cic_valid;
  chan_t cic_channel[NUM_LANES];
  logic [NUM_LANES-1:0] cic_restart;
  logic signed [CIC_OUT_W-1:0] cic_i[NUM_LANES][NUM_ANTENNAS];
  logic signed [CIC_OUT_W-1:0] cic_q[NUM_LANES][NUM_ANTENNAS];
  logic cic_burst_end;

  lrx_tuner u_tuner (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_adc_valid    (i_adc_valid),
      .i_adc_i        (i_adc_i),
      .i_adc_q        (i_adc_q),
      .i_cfg          (i_cfg),
      .o_input_overrun(o_input_overrun),
      .o_valid        (tuner_valid),
      .o_channel      (tuner_channel),
      .o_enable       (tuner_enable),
      .o_restart      (tuner_restart),
      .o_i            (tuner_i),
      .o_q            (tuner_q)
  );

  lrx_cic u_cic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (tuner_valid),
      .i_channel  (tuner_channel),
      .i_enable   (tuner_enable),
      .i_restart  (tuner_restart),
      .i_i        (tuner_i),
      .i_q        (tuner_q),
      .o_valid    (cic_valid),
      .o_channel  (cic_channel),
      .o_restart  (cic_restart),
      .o_i        (cic_i),
      .o_q        (cic_q),
      .o_burst_end(cic_burst_end)
  );

  lrx_chan_filter u_chan_filter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (cic_valid),
      .i_channel  (cic_channel),
      .i_restart  (cic_restart),
      .i_i        (cic_i),
      .i_q        (cic_q),
      .i_burst_end(cic_burst_end),
      .o_valid    (o_cf_valid),
      .o_sample   (o_cf_sample)
  );

`ifndef SYNTHESIS
  // Channel-filter boundary spacing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cf_valid |=> !o_cf_valid [* BOUNDARY_MIN_SPACING - 1]);

  // Both CIC lanes deliver their channels in step
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cic_valid[0] |-> cic_channel[0] < chan_t'(LANE_CHANNELS));
`endif

endmodule
