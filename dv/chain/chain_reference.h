// Expected values of the symbol path, from the bit-true model
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "lrx_model.h"

namespace chain {

// A symbol with its place in the stream, for the latency and truth checks
struct ExpectedSymbol {
  lrx::Symbol symbol;
  int64_t base = 0;   // absolute period of the symbol position
  int64_t start = 0;  // absolute period of the stream's burst start
  int step = 0;       // timing change from the previous symbol of the stream
};

// Matched filter, burst detector with the test's frame sync inputs, timing unit
// and detector, chained as in lrx_backend
class ChainReference {
 public:
  explicit ChainReference(const lrx::BurstDetectConfig& config) : config_(config) { reset(); }
  void reset();
  void set_frame_open(int channel, bool open) { frame_open_[channel] = open; }
  void release(int channel) { burst_detect_.release(channel); }
  void set_noise_shift(int shift) {
    config_.noise_shift = shift;
    burst_detect_.config.noise_shift = shift;
  }
  // Effective antenna enables, channel enable and ANT_ENABLE together
  void set_antenna_enable(const std::array<uint16_t, lrx::NUM_ANTENNAS>& enable) {
    config_.antenna_enable = enable;
    burst_detect_.set_antenna_enable(enable);
  }
  // One boundary sample with its period counted from the start of the test; whatever it
  // produces is appended
  void push(const lrx::CfSample& sample, int64_t period);

  std::vector<lrx::MfSample> mf;
  std::vector<lrx::BurstStart> bursts;
  std::vector<ExpectedSymbol> symbols;
  std::vector<lrx::Decision> decisions;

 private:
  lrx::BurstDetectConfig config_;
  lrx::MatchedFilter matched_filter_;
  lrx::BurstDetect burst_detect_;
  lrx::Timing timing_;
  lrx::Detector detector_;
  std::array<bool, lrx::NUM_CHANNELS> frame_open_{};
  std::array<int64_t, lrx::NUM_CHANNELS> newest_{};
  std::array<int64_t, lrx::NUM_CHANNELS> last_burst_{};
  std::array<int64_t, lrx::NUM_CHANNELS> stream_start_{};
  std::array<int, lrx::NUM_CHANNELS> last_timing_{};
  std::vector<lrx::Symbol> scratch_;
};

}  // namespace chain
