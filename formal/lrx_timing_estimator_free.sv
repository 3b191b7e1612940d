// Stand-in for the timing estimator in the timing weights proof. Its outputs
// come straight from free inputs of the proof harness, so the proof takes
// every estimate, acquisition, channel, period and timing in every cycle.
// The weights of a stream do not depend on the estimator, and the solver no
// longer carries its per-channel sums and CORDIC. (An output left undriven
// would not do: the frontend drives it with x, which the optimizer folds.)
module lrx_timing_estimator
  import lrx_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  chan_mask_t                    i_enable,
    input  logic                          i_valid,
    input  mf_sample_t                    i_sample,
    input  logic                          i_clear,
    input  weights_t                      i_weights,
    input  mf_lane_t   [NUM_ANTENNAS-1:0] i_old_lane,
    output logic                          o_valid,
    output logic                          o_acquired,
    output chan_mask_t                    o_acquiring,
    output chan_t                         o_channel,
    output period_t                       o_period,
    output timing_t                       o_timing
);

  assign o_valid    = lrx_timing_weights_formal.i_estimate_valid;
  assign o_acquired = lrx_timing_weights_formal.i_estimate_acquired;
  assign o_acquiring = lrx_timing_weights_formal.i_estimate_acquiring;
  assign o_channel  = lrx_timing_weights_formal.i_estimate_channel;
  assign o_period   = lrx_timing_weights_formal.i_estimate_period;
  assign o_timing   = lrx_timing_weights_formal.i_estimate_timing;

endmodule
