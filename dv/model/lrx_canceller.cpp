// Adjacent-channel interference canceller
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

namespace {

constexpr int EXPONENT_MAX = 7;
constexpr int OUT_MIN = -2048;
constexpr int OUT_MAX = 2047;
constexpr int64_t LEAK_LIMIT = (int64_t(1) << 20) - 1;
constexpr int64_t SUBTRACT_MIN = -(int64_t(1) << 15);
constexpr int64_t SUBTRACT_MAX = (int64_t(1) << 15) - 1;
constexpr int64_t ERROR_MIN = -(int64_t(1) << 23);
constexpr int64_t ERROR_MAX = (int64_t(1) << 23) - 1;
constexpr int64_t TAP_MIN = -(int64_t(1) << (CANCEL_TAP_W - 1));
constexpr int64_t TAP_MAX = (int64_t(1) << (CANCEL_TAP_W - 1)) - 1;
constexpr int ROTATE_SHIFT = 15;
constexpr int STEP_MASK = (1 << CANCEL_STEP_W) - 1;

// Left shift by multiplication, defined for negative values too
int64_t shift_up(int64_t value, int shift) { return value * (int64_t(1) << shift); }

int64_t ring_distance(int later, int earlier) { return (later - earlier) & 255; }

struct Complex {
  int64_t re = 0, im = 0;
};

}  // namespace

void Canceller::reset() {
  for (Channel& ch : channel_) ch = Channel{};
  reference_.fill(0);
  saturated = 0;
  last = CancelObservation{};
}

uint16_t Canceller::victims() const {
  uint16_t mask = 0;
  for (int c = 0; c < NUM_CHANNELS; c++)
    if (channel_[c].victim) mask |= uint16_t(1u << c);
  return mask;
}

void Canceller::set_enable(uint16_t enable) {
  for (int c = 0; c < NUM_CHANNELS; c++) {
    const bool now = (enable >> c) & 1;
    Channel& ch = channel_[c];
    if (now && !ch.enabled) enable_channel(c);
    if (!now) ch.victim = false;
    ch.enabled = now;
  }
}

void Canceller::enable_channel(int channel) {
  Channel& ch = channel_[channel];
  for (RingEntry& entry : ch.ring) entry.written = false;
  ch.victim = (config.enable >> channel) & 1;
  ch.source = config.source[channel] & (NUM_CHANNELS - 1);
  ch.delay_written.fill(false);
  for (auto& taps : ch.taps) taps.fill(Tap{});
  ch.phi = 0;
  ch.stored = false;
  ch.output_referenced = false;
  ch.computed = false;
  ch.block_cancelled.fill(false);
  ch.rise_short.fill(0);
  ch.rise_slow.fill(0);
  ch.count = 0;
  ch.hold = 0;
  ch.acquire_hold = 0;
  ch.retune_pending = false;
  // a burst start seen before the enable must not clear the taps later
  ch.applied_toggle = channel_[ch.source].start_toggle;
}

void Canceller::retune(int channel) {
  for (int v = 0; v < NUM_CHANNELS; v++)
    if (v == channel || channel_[v].source == channel) channel_[v].retune_pending = true;
}

void Canceller::push_symbol(const Symbol& symbol) {
  Channel& ch = channel_[symbol.channel & (NUM_CHANNELS - 1)];
  const int position = (symbol.period - symbol.slip) & 255;
  RingEntry& entry = ch.ring[(position >> 2) & (CANCEL_SLOTS - 1)];
  entry.written = true;
  ch.age = 0;
  entry.position = position;
  entry.ready = symbol.ready & 255;
  entry.replay = symbol.replay;
  entry.squelch = symbol.squelch;
  entry.lane = symbol.lane;
  if (symbol.burst_start) {
    ch.start_toggle = !ch.start_toggle;
    ch.start_ready = symbol.ready & 255;
  }
}

CfSample Canceller::push(const CfSample& sample, uint16_t acquiring, uint16_t frame_active) {
  const int channel = sample.channel & (NUM_CHANNELS - 1);
  const int period = sample.period & 255;
  const uint16_t bit = uint16_t(1u << channel);
  Channel& ch = channel_[channel];
  last = CancelObservation{};
  last.channel = channel;

  // ring slots of a stream that ended long ago are dropped
  if (ch.age < CANCEL_RING_AGE && ++ch.age == CANCEL_RING_AGE)
    for (RingEntry& entry : ch.ring) entry.written = false;

  if (!ch.victim) {
    reference_[period] &= uint16_t(~bit);
    return sample;
  }

  // output of this period
  CfSample out = sample;
  if (ch.stored) {
    out.lane = ch.output;
  } else {
    out.lane = {};
  }
  if (ch.stored && ch.output_referenced)
    reference_[period] |= bit;
  else
    reference_[period] &= uint16_t(~bit);

  // rise detector
  bool rise = false;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    const Lane& x = sample.lane[a];
    const int p = log_power(x.i, x.q, x.exponent);
    ch.rise_short[a] += ((p << 4) - ch.rise_short[a]) >> 2;
    if (ch.count < CANCEL_RISE_WARMUP)
      ch.rise_slow[a] = ch.rise_short[a];
    else
      ch.rise_slow[a] += (ch.rise_short[a] - ch.rise_slow[a]) >> 6;
    if (ch.count >= CANCEL_RISE_WARMUP && (ch.rise_short[a] >> 4) > (ch.rise_slow[a] >> 4) + CANCEL_RISE_DELTA)
      rise = true;
  }
  ch.count = std::min(ch.count + 1, CANCEL_RISE_WARMUP);
  ch.hold = rise ? CANCEL_RISE_HOLD : std::max(ch.hold - 1, 0);
  last.rise = rise;

  // delay line
  ch.delay[period & (CANCEL_DELAY_ENTRIES - 1)] = sample.lane;
  ch.delay_written[period & (CANCEL_DELAY_ENTRIES - 1)] = true;

  compute(ch, channel, period, acquiring, frame_active);
  return out;
}

void Canceller::compute(Channel& ch, int channel, int period, uint16_t acquiring, uint16_t frame_active) {
  const int m = (period + 1) & 255;
  const int n = (m - CANCEL_DELAY) & 255;
  const int slot = n & (CANCEL_DELAY_ENTRIES - 1);
  std::array<Lane, NUM_ANTENNAS> x{};
  if (ch.delay_written[slot]) x = ch.delay[slot];
  last.computed = true;
  last.out_period = m;

  // clears, ahead of this compute; an inactive pairing keeps its taps clear
  const Channel& src = channel_[ch.source];
  const bool active = ch.source != channel && src.enabled && !src.victim;
  int cause = ch.computed ? 0 : 1;
  if (ch.retune_pending) {
    ch.retune_pending = false;
    cause |= 2;
  }
  if (!active) {
    ch.applied_toggle = src.start_toggle;
    cause |= 8;
  } else if (src.start_toggle != ch.applied_toggle && ring_distance(period, src.start_ready) < 128) {
    ch.applied_toggle = src.start_toggle;
    cause |= 4;
  }
  if (cause) {
    for (auto& taps : ch.taps) taps.fill(Tap{});
    ch.phi = 0;
  }
  last.cleared = cause != 0;
  last.clear_cause = cause;

  // usable ring entries of an active pairing
  std::array<int, CANCEL_SLOTS> usable{};
  std::array<int, CANCEL_SLOTS> tap_index{};
  int count = 0;
  if (active) {
    for (int k = 0; k < CANCEL_SLOTS; k++) {
      const RingEntry& entry = src.ring[k];
      const int j = (n + CANCEL_LEAD - entry.position) & 255;
      if (!entry.written || j >= CANCEL_TAPS || ring_distance(period, entry.ready) >= 128 || !entry.squelch) continue;
      usable[count] = k;
      tap_index[count] = j;
      count++;
      if (entry.replay) last.replayed++;
    }
  }
  last.usable = count;

  // headroom mode, taken once per output block
  if (m % CF_BLOCK == 0 || !ch.computed)
    for (int a = 0; a < NUM_ANTENNAS; a++)
      ch.block_cancelled[a] = active && x[a].exponent < EXPONENT_MAX && count > 0;

  // the acquisition counts for 16 more computes, which cover the replay
  const bool acquiring_now = (acquiring >> channel) & 1;
  const bool acquisition = acquiring_now || ch.acquire_hold > 0;
  ch.acquire_hold = acquiring_now ? CANCEL_ACQUIRE_HOLD : std::max(ch.acquire_hold - 1, 0);
  const bool slow = acquisition || ((frame_active >> channel) & 1) || ch.hold > 0;
  const int step = (slow ? config.step_slow : config.step_fast) & STEP_MASK;
  last.slow = slow;

  const int phase = int(ch.phi >> 20);
  const int64_t rsn = tuner_sine(phase);
  const int64_t rc = tuner_sine((phase + 1024) & 4095);

  bool referenced = false;
  bool saturation = false;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    Lane& result = ch.output[a];
    result = x[a];
    const int ex = x[a].exponent;
    if (!ch.block_cancelled[a] || ex >= EXPONENT_MAX) continue;
    last.cancelled[a] = true;
    auto& taps = ch.taps[a];

    // leakage
    Complex acc;
    for (int k = 0; k < count; k++) {
      const Lane& y = src.ring[usable[k]].lane[a];
      const Tap& w = taps[tap_index[k]];
      const int64_t wr = w.re >> CANCEL_LEAK_GUARD, wi = w.im >> CANCEL_LEAK_GUARD;
      acc.re += shift_up(wr * y.i - wi * y.q, y.exponent);
      acc.im += shift_up(wr * y.q + wi * y.i, y.exponent);
    }
    const int64_t sr = std::clamp(round_shift(acc.re, CANCEL_TAP_FRAC - CANCEL_LEAK_GUARD), -LEAK_LIMIT, LEAK_LIMIT);
    const int64_t si = std::clamp(round_shift(acc.im, CANCEL_TAP_FRAC - CANCEL_LEAK_GUARD), -LEAK_LIMIT, LEAK_LIMIT);
    const int64_t lr = round_shift(sr * rc - si * rsn, ROTATE_SHIFT);
    const int64_t li = round_shift(sr * rsn + si * rc, ROTATE_SHIFT);
    const int64_t mr = std::clamp(round_shift(lr, ex), SUBTRACT_MIN, SUBTRACT_MAX);
    const int64_t mi = std::clamp(round_shift(li, ex), SUBTRACT_MIN, SUBTRACT_MAX);

    // output with one bit of headroom
    const int64_t dr = x[a].i - mr, di = x[a].q - mi;
    const int64_t hr = round_shift(dr, 1), hi = round_shift(di, 1);
    result.exponent = ex + 1;
    result.i = int32_t(std::clamp<int64_t>(hr, OUT_MIN, OUT_MAX));
    result.q = int32_t(std::clamp<int64_t>(hi, OUT_MIN, OUT_MAX));
    if (result.i != hr || result.q != hi) saturation = true;
    if (count == 0) continue;
    referenced = true;

    // update, with the error turned back into the source's frame
    const int64_t er = shift_up(dr, ex), ei = shift_up(di, ex);
    const int64_t esr = std::clamp(round_shift(er * rc + ei * rsn, ROTATE_SHIFT), ERROR_MIN, ERROR_MAX);
    const int64_t esi = std::clamp(round_shift(ei * rc - er * rsn, ROTATE_SHIFT), ERROR_MIN, ERROR_MAX);
    int emax = 0;
    for (int k = 0; k < count; k++) emax = std::max(emax, src.ring[usable[k]].lane[a].exponent);
    for (int k = 0; k < count; k++) {
      const Lane& y = src.ring[usable[k]].lane[a];
      Tap& w = taps[tap_index[k]];
      const int64_t ir = shift_up(esr * y.i + esi * y.q, y.exponent);
      const int64_t ii = shift_up(esi * y.i - esr * y.q, y.exponent);
      const int shift = 2 * emax + step;
      w.re = std::clamp(w.re + round_shift(shift_up(ir, CANCEL_NORM_UP), shift), TAP_MIN, TAP_MAX);
      w.im = std::clamp(w.im + round_shift(shift_up(ii, CANCEL_NORM_UP), shift), TAP_MIN, TAP_MAX);
    }
  }

  ch.phi += uint32_t(CANCEL_PHASE_STEP) * (config.phase_increment[ch.source] - config.phase_increment[channel]);
  ch.stored = true;
  ch.output_referenced = referenced;
  ch.computed = true;
  if (saturation) saturated |= uint16_t(1u << channel);
  last.saturated = saturation;
  last.referenced = referenced;
}

}  // namespace lrx
