// Burst detector: log power, short-term average, noise floor, squelch and arming
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

namespace {
constexpr int SEED_START = 64;
constexpr int WARM_UP = 128;
constexpr int COUNTER_MAX = 65535;
constexpr int CALM_SPELL = 16;
}  // namespace

int log_power(int32_t i, int32_t q, int exponent) {
  const uint64_t power = uint64_t(int64_t(i) * i) + uint64_t(int64_t(q) * q);
  if (power == 0) return 0;
  int k = 63;
  while (!((power >> k) & 1)) k--;
  const int fraction = int(((power << 8) >> k) & 255);
  return 256 * (k + 2 * exponent) + fraction;
}

void BurstDetect::reset() {
  for (auto& state : state_) state = State{};
}

bool BurstDetect::push(const MfSample& sample, bool frame_open, BurstStart& start) {
  State& st = state_[sample.channel];
  const int p = log_power(sample.i, sample.q, sample.exponent);
  const int s = (p + st.history[0] + st.history[1] + st.history[2]) >> 2;
  st.history[2] = st.history[1];
  st.history[1] = st.history[0];
  st.history[0] = p;

  const int n = st.count;
  const bool warm = n >= WARM_UP;
  const int floor_before = int(st.noise >> 16);
  const bool above = warm && s > floor_before + config.ramp_delta;
  const bool low = s <= floor_before + (config.ramp_delta >> 1);

  // squelch
  if (!st.squelch) {
    if (s >= config.squelch_open) {
      st.squelch = true;
      st.below = 0;
    }
  } else if (s < config.squelch_close) {
    st.below = std::min(st.below + 1, COUNTER_MAX);
    if (st.below >= std::max(config.squelch_hang, 1)) {
      st.squelch = false;
      st.below = 0;
    }
  } else {
    st.below = 0;
  }
  st.quiet = st.squelch ? 0 : std::min(st.quiet + 1, COUNTER_MAX);

  // noise floor
  if (n >= SEED_START && n < WARM_UP) {
    st.noise += uint32_t(p) << 10;
  } else if (warm && !st.squelch) {
    int shift = config.noise_shift;
    if (above) shift += 4;
    const int64_t difference = (int64_t(s) << 16) - int64_t(st.noise);
    st.noise = uint32_t(int64_t(st.noise) + (difference >> shift));
  }

  // ramp after a calm spell or a frame's release, and arming
  const bool ended = st.after_frame || (st.release_pending && st.release_frame);
  const bool fire = st.armed && above && st.calm == CALM_SPELL;
  if (!warm) {
    st.calm = CALM_SPELL;
  } else if (above) {
    st.calm = 0;
  } else if (ended) {
    st.calm = CALM_SPELL;
  } else if (low) {
    st.calm = std::min(st.calm + 1, CALM_SPELL);
  } else if (st.calm < CALM_SPELL) {
    st.calm = 0;
  }
  const bool arm_rule = !frame_open ? (!st.squelch || st.release_pending) : st.quiet >= std::max(config.bridge_time, 1);
  st.armed = fire ? false : (st.armed || (warm && arm_rule));
  st.after_frame = ended && above && !fire;
  st.release_pending = false;
  st.release_frame = false;
  st.frame_seen = frame_open;
  st.count = std::min(n + 1, WARM_UP);

  last.channel = sample.channel;
  last.power = p;
  last.short_term = s;
  last.floor = floor_before;
  last.noise = st.noise;
  last.above = above;
  last.squelch = st.squelch;
  last.armed = st.armed;
  last.calm = st.calm;

  if (fire) {
    start.channel = sample.channel;
    start.period = sample.period;
    start.power = s;
  }
  return fire;
}

}  // namespace lrx
