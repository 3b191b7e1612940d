// Matched filter with exponent alignment over the span, one MAC per antenna lane
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

void MatchedFilter::reset() {
  for (auto& st : state_) st = State{};
}

MfSample MatchedFilter::push(const CfSample& sample) {
  State& st = state_[sample.channel];
  const int pos = st.wptr;
  for (int a = 0; a < NUM_ANTENNAS; a++) st.history[a][pos] = sample.lane[a];
  st.wptr = (st.wptr + 1) % 64;
  st.fill = std::min(st.fill + 1, MF_TAPS);

  MfSample out;
  out.channel = sample.channel;
  out.period = sample.period;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    const auto& history = st.history[a];
    int emax = 0;
    for (int k = 0; k < st.fill; k++) emax = std::max(emax, history[(pos - k + 64) % 64].exponent);
    int64_t acc_i = 0, acc_q = 0;
    for (int k = 0; k < st.fill; k++) {
      const Lane& tap = history[(pos - k + 64) % 64];
      const int shift = emax - tap.exponent;
      acc_i += int64_t(MF_COEF[k]) * round_shift(tap.i, shift);
      acc_q += int64_t(MF_COEF[k]) * round_shift(tap.q, shift);
    }
    out.lane[a].exponent = emax;
    out.lane[a].i = int32_t(std::clamp<int64_t>(round_shift(acc_i, 14), -32768, 32767));
    out.lane[a].q = int32_t(std::clamp<int64_t>(round_shift(acc_q, 14), -32768, 32767));
  }
  return out;
}

}  // namespace lrx
