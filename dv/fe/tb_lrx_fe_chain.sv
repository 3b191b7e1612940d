// Front end followed by the matched filter, with flat ports for the C++ testbench
module tb_lrx_fe_chain
  import lrx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADC words of both antennas
    input logic                    i_adc_valid,
    input logic signed [ADC_W-1:0] i_adc_i,
    input logic signed [ADC_W-1:0] i_adc_q,
    input logic signed [ADC_W-1:0] i_adc_b_i,
    input logic signed [ADC_W-1:0] i_adc_b_q,

    // Channel enables, antenna enables and phase increments
    input logic [NUM_CHANNELS-1:0]                   i_enable,
    input logic [NUM_ANTENNAS-1:0][NUM_CHANNELS-1:0] i_antenna_enable,
    input logic [NUM_CHANNELS-1:0][     PHASE_W-1:0] i_phase_increment,

    // Channel-filter boundary, lane 0 is antenna A
    output logic                                   o_cf_valid,
    output logic [      CHAN_W-1:0]                o_cf_channel,
    output logic [    PERIOD_W-1:0]                o_cf_period,
    output logic [NUM_ANTENNAS-1:0][    EXP_W-1:0] o_cf_exponent,
    output logic [NUM_ANTENNAS-1:0][CF_MANT_W-1:0] o_cf_i,
    output logic [NUM_ANTENNAS-1:0][CF_MANT_W-1:0] o_cf_q,
    output logic                                   o_input_overrun,

    // Matched filter output
    output logic                                   o_mf_valid,
    output logic [      CHAN_W-1:0]                o_mf_channel,
    output logic [    PERIOD_W-1:0]                o_mf_period,
    output logic [NUM_ANTENNAS-1:0][    EXP_W-1:0] o_mf_exponent,
    output logic [NUM_ANTENNAS-1:0][MF_MANT_W-1:0] o_mf_i,
    output logic [NUM_ANTENNAS-1:0][MF_MANT_W-1:0] o_mf_q
);

  frontend_cfg_t                    cfg;
  cf_sample_t                       cf_sample;
  mf_sample_t                       mf_sample;
  adc_word_t     [NUM_ANTENNAS-1:0] adc_i;
  adc_word_t     [NUM_ANTENNAS-1:0] adc_q;

  assign adc_i[ANTENNA_A] = i_adc_i;
  assign adc_q[ANTENNA_A] = i_adc_q;
  assign adc_i[ANTENNA_B] = i_adc_b_i;
  assign adc_q[ANTENNA_B] = i_adc_b_q;

  assign cfg.enable = i_enable;
  assign cfg.phase_increment = i_phase_increment;

  // Effective antenna enables, as the register block forms them
  for (genvar antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin : gen_antenna
    assign cfg.antenna_enable[antenna] = i_enable & i_antenna_enable[antenna];
    assign o_cf_exponent[antenna] = cf_sample.lane[antenna].exponent;
    assign o_cf_i[antenna] = cf_sample.lane[antenna].i;
    assign o_cf_q[antenna] = cf_sample.lane[antenna].q;
    assign o_mf_exponent[antenna] = mf_sample.lane[antenna].exponent;
    assign o_mf_i[antenna] = mf_sample.lane[antenna].i;
    assign o_mf_q[antenna] = mf_sample.lane[antenna].q;
  end

  lrx_frontend u_frontend (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_adc_valid    (i_adc_valid),
      .i_adc_i        (adc_i),
      .i_adc_q        (adc_q),
      .i_cfg          (cfg),
      .o_cf_valid     (o_cf_valid),
      .o_cf_sample    (cf_sample),
      .o_input_overrun(o_input_overrun)
  );

  // The back end sees the same channel enables as the front end
  lrx_matched_filter u_matched_filter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_valid (o_cf_valid),
      .i_sample(cf_sample),
      .o_valid (o_mf_valid),
      .o_sample(mf_sample)
  );

  assign o_cf_channel = cf_sample.channel;
  assign o_cf_period  = cf_sample.period;
  assign o_mf_channel = mf_sample.channel;
  assign o_mf_period  = mf_sample.period;

endmodule
