// Expected values of the symbol path
#include "chain_reference.h"

namespace chain {

void ChainReference::reset() {
  matched_filter_.reset();
  burst_detect_.reset();
  burst_detect_.config = config_;
  burst_detect_.set_antenna_enable(config_.antenna_enable);
  timing_.reset();
  detector_.reset();
}

void ChainReference::push(const lrx::CfSample& sample, int64_t period) {
  const int channel = sample.channel;
  newest_[channel] = period;

  const lrx::MfSample out = matched_filter_.push(sample);
  mf.push_back(out);

  // The burst start of a sample applies from the channel's next sample, as in lrx::Backend. The cases give
  // frame levels but no header-due level, so a ramp never waits here.
  lrx::BurstStart start;
  const bool fired = burst_detect_.push(out, frame_open_[channel], false, start);
  scratch_.clear();
  timing_.push(out, scratch_);
  if (fired) {
    bursts.push_back(start);
    timing_.burst_start(start);
    last_burst_[channel] = newest_[channel];
  }

  for (const lrx::Symbol& symbol : scratch_) {
    ExpectedSymbol expected;
    expected.symbol = symbol;
    expected.base = newest_[channel] - ((newest_[channel] - symbol.period) & 255);
    if (symbol.burst_start) stream_start_[channel] = last_burst_[channel];
    expected.start = stream_start_[channel];
    expected.step = symbol.burst_start ? 0 : int(lrx::wrap_signed(symbol.timing - last_timing_[channel], 16));
    last_timing_[channel] = symbol.timing;
    symbols.push_back(expected);
    decisions.push_back(detector_.push(symbol));
  }
}

}  // namespace chain
