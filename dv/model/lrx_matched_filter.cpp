// Matched filter with exponent alignment over the span
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

void MatchedFilter::reset() {
  for (auto& st : state_) st = State{};
}

MfSample MatchedFilter::push(const CfSample& sample) {
  State& st = state_[sample.channel];
  const int pos = st.wptr;
  st.exponent[pos] = sample.exponent;
  st.i[pos] = sample.i;
  st.q[pos] = sample.q;
  st.wptr = (st.wptr + 1) % 64;
  st.fill = std::min(st.fill + 1, MF_TAPS);

  int emax = 0;
  for (int k = 0; k < st.fill; k++) emax = std::max(emax, st.exponent[(pos - k + 64) % 64]);
  int64_t acc_i = 0, acc_q = 0;
  for (int k = 0; k < st.fill; k++) {
    const int index = (pos - k + 64) % 64;
    const int shift = emax - st.exponent[index];
    acc_i += int64_t(MF_COEF[k]) * round_shift(st.i[index], shift);
    acc_q += int64_t(MF_COEF[k]) * round_shift(st.q[index], shift);
  }
  MfSample out;
  out.channel = sample.channel;
  out.period = sample.period;
  out.exponent = emax;
  out.i = int32_t(std::clamp<int64_t>(round_shift(acc_i, 14), -32768, 32767));
  out.q = int32_t(std::clamp<int64_t>(round_shift(acc_q, 14), -32768, 32767));
  return out;
}

}  // namespace lrx
