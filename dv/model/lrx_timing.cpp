// Timing unit: Oerder-Meyr acquisition, sliding estimates and cubic Lagrange interpolation
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

namespace {

constexpr int BUFFER = 128;
constexpr int ACQUIRE_SAMPLES = 96;
constexpr int PRE_TRIGGER = 16;
constexpr int SUM_W = 48;
constexpr int SYM_MAX = 32767;
constexpr int SYM_MIN = -32768;

bool fits16(int64_t v) { return v >= SYM_MIN && v <= SYM_MAX; }

}  // namespace

int timing_from_sums(int64_t re, int64_t im) {
  const int shift = std::min(SUM_W - signed_width(re), SUM_W - signed_width(im));
  const int64_t x = int64_t(uint64_t(re) << shift) >> 30;
  const int64_t y = int64_t(uint64_t(im) << shift) >> 30;
  const int angle = cordic_angle(x, y);
  return (-angle) & 0xFFFF;
}

void lagrange_weights(int mu, std::array<int64_t, 4>& h) {
  const int64_t m = int64_t(mu) << 2;
  const int64_t a = (m * (m - 65536)) >> 16;
  const int64_t a6 = (a * 21845) >> 17;
  const int64_t b2 = (a >> 1) - 65536;
  h[0] = -((a6 * (m - 131072)) >> 16);
  h[3] = (a6 * (m + 65536)) >> 16;
  h[1] = (b2 * (m - 65536)) >> 16;
  h[2] = -((b2 * m) >> 16);
}

void Timing::reset() {
  for (auto& st : state_) st = State{};
}

void Timing::clear_channel(int channel) {
  // the buffer is a RAM and keeps its contents
  const auto buffer = state_[channel].buffer;
  state_[channel] = State{};
  state_[channel].buffer = buffer;
}

void Timing::burst_start(const BurstStart& start) {
  State& st = state_[start.channel];
  st.pending = true;
  st.start_period = start.period;
  st.start_power = start.power;
  st.start_abs = st.newest - ((st.newest - start.period) & 255);
  // end rule: every symbol with base + 2 <= P1 has already left, the old stream stops here
  st.run = false;
  st.estimating = false;
}

Symbol Timing::interpolate(const State& st) const {
  std::array<const Entry*, 4> support;
  int e_max = 0;
  static const Entry zero{};
  for (int k = 0; k < 4; k++) {
    const int64_t period = st.base - 1 + k;
    // entries from before the channel's first sample since enable read as zero
    support[k] = (period < st.newest - (BUFFER - 1)) ? &zero : &st.buffer[period & (BUFFER - 1)];
    e_max = std::max(e_max, support[k]->exponent);
  }
  std::array<int64_t, 4> h;
  lagrange_weights(st.mu, h);
  int64_t si = 0, sq = 0;
  for (int k = 0; k < 4; k++) {
    const int shift = e_max - support[k]->exponent;
    si += h[k] * (int64_t(support[k]->i) >> shift);
    sq += h[k] * (int64_t(support[k]->q) >> shift);
  }
  const int64_t y1i = (si + (1 << 15)) >> 16, y1q = (sq + (1 << 15)) >> 16;
  Symbol symbol;
  symbol.channel = int(&st - state_.data());
  symbol.burst_start = st.first;
  symbol.period = int(st.base & 255);
  symbol.timing = st.timing;
  symbol.power = st.power;
  if (fits16(y1i) && fits16(y1q)) {
    symbol.exponent = e_max;
    symbol.i = int32_t(y1i);
    symbol.q = int32_t(y1q);
  } else if (e_max < 7) {
    symbol.exponent = e_max + 1;
    symbol.i = int32_t((si + (1 << 16)) >> 17);
    symbol.q = int32_t((sq + (1 << 16)) >> 17);
  } else {
    symbol.exponent = 7;
    symbol.i = int32_t(std::clamp<int64_t>(y1i, SYM_MIN, SYM_MAX));
    symbol.q = int32_t(std::clamp<int64_t>(y1q, SYM_MIN, SYM_MAX));
  }
  return symbol;
}

void Timing::push(const MfSample& sample, std::vector<Symbol>& out) {
  State& st = state_[sample.channel];
  if (!st.written) {
    st.newest = sample.period;
    st.written = true;
    // older entries of the RAM are never read: see the window check in interpolate
    st.buffer.fill(Entry{});
  } else {
    st.newest += ((sample.period - st.newest) & 255);
  }
  Entry& slot = st.buffer[st.newest & (BUFFER - 1)];
  const Entry old = slot;
  slot = Entry{sample.exponent, sample.i, sample.q};

  if (st.pending) {
    st.pending = false;
    st.fill = 0;
    st.re = st.im = 0;
    st.acquire = true;
    st.count = 0;
  }

  // estimator window
  const int64_t term = int64_t(uint64_t(int64_t(sample.i) * sample.i + int64_t(sample.q) * sample.q) << (2 * sample.exponent)) >> 4;
  int64_t delta = term;
  if (st.fill == BUFFER) {
    delta -= int64_t(uint64_t(int64_t(old.i) * old.i + int64_t(old.q) * old.q) << (2 * old.exponent)) >> 4;
  } else {
    st.fill++;
  }
  switch (st.newest & 3) {
    case 0:
      st.re += delta;
      break;
    case 1:
      st.im -= delta;
      break;
    case 2:
      st.re -= delta;
      break;
    default:
      st.im += delta;
      break;
  }

  // acquisition, then a sliding estimate for every sample until the next burst start
  if (st.acquire && ++st.count == ACQUIRE_SAMPLES) {
    st.acquire = false;
    st.timing = timing_from_sums(st.re, st.im);
    st.acquisition = Acquisition{st.re, st.im, st.timing, st.start_period};
    st.mu = st.timing & 0x3FFF;
    st.base = st.start_abs - PRE_TRIGGER + (((st.timing >> 14) - st.start_abs) & 3);
    st.power = st.start_power;
    st.first = true;
    st.resolved = true;
    st.run = true;
    st.estimating = true;
    st.acquired = st.newest;
    st.estimate[st.newest & 255] = st.timing;
  } else if (st.estimating) {
    st.estimate[st.newest & 255] = timing_from_sums(st.re, st.im);
  }

  while (st.run) {
    if (!st.resolved) {
      const int64_t nominal = st.base + 4;
      if (nominal <= st.acquired) {
        st.base = nominal;
      } else if (nominal <= st.newest) {
        const int timing = st.estimate[nominal & 255];
        const int step = int(wrap_signed(timing - st.timing, 16));
        const int64_t position = nominal * 16384 + st.mu + step;
        st.base = position >> 14;
        st.mu = int(position & 16383);
        st.timing = timing;
      } else {
        break;
      }
      st.resolved = true;
    }
    if (st.base + 2 > st.newest) break;
    out.push_back(interpolate(st));
    st.first = false;
    st.resolved = false;
  }
}

}  // namespace lrx
