// Timing unit: Oerder-Meyr acquisition, sliding estimates and cubic Lagrange interpolation
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

namespace {

constexpr int BUFFER = 128;
constexpr int ACQUIRE_SAMPLES = 96;
constexpr int PRE_TRIGGER = 16;
constexpr int SUM_W = 48;
constexpr int COMBINED_W = 49;
constexpr int POWER_FRAC_W = 4;
constexpr int POWER_AVG_SHIFT = 2;
constexpr int SYM_MAX = 32767;
constexpr int SYM_MIN = -32768;
constexpr int SLIP_W = 8;

bool fits16(int64_t v) { return v >= SYM_MIN && v <= SYM_MAX; }

int64_t window_term(const Lane& lane) {
  const uint64_t power = uint64_t(int64_t(lane.i) * lane.i + int64_t(lane.q) * lane.q);
  return int64_t(power << (2 * lane.exponent)) >> 4;
}

}  // namespace

int timing_from_sums(int64_t re, int64_t im) {
  const int shift = std::min(SUM_W - signed_width(re), SUM_W - signed_width(im));
  const int64_t x = int64_t(uint64_t(re) << shift) >> 30;
  const int64_t y = int64_t(uint64_t(im) << shift) >> 30;
  const int angle = cordic_angle(x, y);
  return (-angle) & 0xFFFF;
}

void combine_sums(const std::array<int64_t, NUM_ANTENNAS>& re, const std::array<int64_t, NUM_ANTENNAS>& im,
                  const Weights& weights, int64_t& re_combined, int64_t& im_combined) {
  re_combined = 0;
  im_combined = 0;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    const int shift = weights.shift_of(a);
    if (shift < 0) continue;
    re_combined += re[a] >> shift;
    im_combined += im[a] >> shift;
  }
}

int timing_from_combined(int64_t re, int64_t im) {
  const int shift = std::min(COMBINED_W - signed_width(re), COMBINED_W - signed_width(im));
  const int64_t x = int64_t(uint64_t(re) << shift) >> 31;
  const int64_t y = int64_t(uint64_t(im) << shift) >> 31;
  const int angle = cordic_angle(x, y);
  return (-angle) & 0xFFFF;
}

int running_power_step(int average, int p, bool burst_start) {
  if (burst_start) return p << POWER_FRAC_W;
  return average + (((p << POWER_FRAC_W) - average) >> POWER_AVG_SHIFT);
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
  const auto squelch = state_[channel].squelch;
  state_[channel] = State{};
  state_[channel].buffer = buffer;
  state_[channel].squelch = squelch;
}

void Timing::burst_start(const BurstStart& start) {
  State& st = state_[start.channel];
  st.pending = true;
  st.start_period = start.period;
  st.start_weights = start.weights;
  st.start_abs = st.newest - ((st.newest - start.period) & 255);
  // end rule: every symbol with base + 2 <= P1 has already left, the old stream stops here
  st.run = false;
  st.estimating = false;
}

Symbol Timing::interpolate(State& st) {
  std::array<int64_t, 4> h;
  lagrange_weights(st.mu, h);
  Symbol symbol;
  symbol.channel = int(&st - state_.data());
  symbol.burst_start = st.first;
  symbol.period = int(st.base & 255);
  symbol.timing = st.timing;
  symbol.weights = st.weights;

  // canceller fields
  st.slip = st.first ? 0 : int(wrap_signed(st.slip + st.base - st.previous_base - SAMPLES_PER_SYMBOL, SLIP_W));
  st.previous_base = st.base;
  symbol.slip = st.slip;
  const int64_t replay_end = st.acquired + CANCEL_REPLAY_WAIT;
  symbol.replay = st.base + CANCEL_READY_LAG < replay_end;
  symbol.ready = int((symbol.replay ? replay_end : st.base + CANCEL_READY_LAG) & 255);
  const int64_t last_support = st.base + 2;
  symbol.squelch = last_support >= st.newest - (BUFFER - 1) && st.squelch[last_support & (BUFFER - 1)];

  static const Lane zero{};
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    std::array<const Lane*, 4> support;
    int e_max = 0;
    for (int k = 0; k < 4; k++) {
      const int64_t period = st.base - 1 + k;
      // entries from before the channel's first sample since enable read as zero
      support[k] = (period < st.newest - (BUFFER - 1)) ? &zero : &st.buffer[period & (BUFFER - 1)][a];
      e_max = std::max(e_max, support[k]->exponent);
    }
    int64_t si = 0, sq = 0;
    for (int k = 0; k < 4; k++) {
      const int shift = e_max - support[k]->exponent;
      si += h[k] * (int64_t(support[k]->i) >> shift);
      sq += h[k] * (int64_t(support[k]->q) >> shift);
    }
    const int64_t y1i = (si + (1 << 15)) >> 16, y1q = (sq + (1 << 15)) >> 16;
    Lane& lane = symbol.lane[a];
    if (fits16(y1i) && fits16(y1q)) {
      lane.exponent = e_max;
      lane.i = int32_t(y1i);
      lane.q = int32_t(y1q);
    } else if (e_max < 7) {
      lane.exponent = e_max + 1;
      lane.i = int32_t((si + (1 << 16)) >> 17);
      lane.q = int32_t((sq + (1 << 16)) >> 17);
    } else {
      lane.exponent = 7;
      lane.i = int32_t(std::clamp<int64_t>(y1i, SYM_MIN, SYM_MAX));
      lane.q = int32_t(std::clamp<int64_t>(y1q, SYM_MIN, SYM_MAX));
    }

    // running power of the antenna
    const int p = log_power(lane.i, lane.q, lane.exponent);
    st.average[a] = running_power_step(st.average[a], p, st.first);
    symbol.power[a] = st.average[a] >> POWER_FRAC_W;
  }
  return symbol;
}

void Timing::push(const MfSample& sample, std::vector<Symbol>& out, bool squelch) {
  State& st = state_[sample.channel];
  if (!st.written) {
    st.newest = sample.period;
    st.written = true;
    // older entries of the RAM are never read: see the window check in interpolate
    st.buffer.fill(Entry{});
    st.squelch.fill(false);
  } else {
    st.newest += ((sample.period - st.newest) & 255);
  }
  Entry& slot = st.buffer[st.newest & (BUFFER - 1)];
  const Entry old = slot;
  slot = sample.lane;
  st.squelch[st.newest & (BUFFER - 1)] = squelch;

  if (st.pending) {
    st.pending = false;
    st.fill = 0;
    st.re.fill(0);
    st.im.fill(0);
    st.acquire = true;
    st.count = 0;
  }

  // estimator window of each antenna, one fill count for both
  const bool full = st.fill == BUFFER;
  if (!full) st.fill++;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    const int64_t delta = window_term(sample.lane[a]) - (full ? window_term(old[a]) : 0);
    switch (st.newest & 3) {
      case 0:
        st.re[a] += delta;
        break;
      case 1:
        st.im[a] -= delta;
        break;
      case 2:
        st.re[a] -= delta;
        break;
      default:
        st.im[a] += delta;
        break;
    }
  }
  auto estimate = [&st]() {
    int64_t re = 0, im = 0;
    combine_sums(st.re, st.im, st.start_weights, re, im);
    return timing_from_combined(re, im);
  };

  // acquisition, then a sliding estimate for every sample until the next burst start
  if (st.acquire && ++st.count == ACQUIRE_SAMPLES) {
    st.acquire = false;
    st.timing = estimate();
    st.acquisition = Acquisition{};
    combine_sums(st.re, st.im, st.start_weights, st.acquisition.re, st.acquisition.im);
    st.acquisition.re_antenna = st.re;
    st.acquisition.im_antenna = st.im;
    st.acquisition.timing = st.timing;
    st.acquisition.start_period = st.start_period;
    st.acquisition.weights = st.start_weights;
    st.mu = st.timing & 0x3FFF;
    st.base = st.start_abs - PRE_TRIGGER + (((st.timing >> 14) - st.start_abs) & 3);
    st.weights = st.start_weights;
    st.first = true;
    st.resolved = true;
    st.run = true;
    st.estimating = true;
    st.acquired = st.newest;
    st.estimate[st.newest & 255] = st.timing;
  } else if (st.estimating) {
    st.estimate[st.newest & 255] = estimate();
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
