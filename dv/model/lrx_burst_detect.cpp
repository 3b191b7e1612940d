// Burst detector: log power, short-term average, noise floor, squelch and arming
#include <algorithm>
#include <cstdlib>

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

Weights decide_weights(const std::array<bool, NUM_ANTENNAS>& warm, const std::array<int, NUM_ANTENNAS>& floor,
                       const std::array<bool, NUM_ANTENNAS>& above) {
  std::array<bool, NUM_ANTENNAS> valid{};
  for (int a = 0; a < NUM_ANTENNAS; a++) valid[a] = warm[a] && floor[a] >= FLOOR_MIN;
  Weights weights;
  weights.shifted = ANTENNA_A;
  weights.shift = 0;
  if (valid[ANTENNA_A] && valid[ANTENNA_B]) {
    const int d = (std::abs(floor[ANTENNA_A] - floor[ANTENNA_B]) + 128) >> 8;
    weights.shifted = floor[ANTENNA_B] >= floor[ANTENNA_A] ? ANTENNA_B : ANTENNA_A;
    if (d <= WEIGHT_CAP) {
      weights.mask = 3;
      weights.shift = d;
    } else {
      // beyond the cap the quieter antenna keeps the burst only if its own ramp fired
      const int quieter = 1 - weights.shifted;
      weights.mask = 1 << (above[quieter] ? quieter : weights.shifted);
    }
  } else if (valid[ANTENNA_A] || valid[ANTENNA_B]) {
    weights.mask = valid[ANTENNA_A] ? 1 : 2;
  } else {
    weights.mask = (above[ANTENNA_B] ? 2 : 0) | (above[ANTENNA_A] ? 1 : 0);
  }
  return weights;
}

void BurstDetect::reset() {
  for (auto& state : state_) state = State{};
}

void BurstDetect::set_antenna_enable(const std::array<uint16_t, NUM_ANTENNAS>& enable) {
  config.antenna_enable = enable;
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int a = 0; a < NUM_ANTENNAS; a++)
      if (!((enable[a] >> c) & 1)) state_[c].antenna[a] = AntennaState{};
}

bool BurstDetect::push(const MfSample& sample, bool frame_open, bool header_due, BurstStart& start) {
  State& st = state_[sample.channel];
  BurstObservation seen;
  seen.channel = sample.channel;

  // per antenna power, averages and floor before the update
  std::array<int, NUM_ANTENNAS> p{}, s{}, floor_before{};
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    AntennaState& antenna = st.antenna[a];
    const bool enable = (config.antenna_enable[a] >> sample.channel) & 1;
    if (!enable) antenna = AntennaState{};
    const Lane& lane = sample.lane[a];
    p[a] = log_power(lane.i, lane.q, lane.exponent);
    s[a] = (p[a] + antenna.history[0] + antenna.history[1] + antenna.history[2]) >> 2;
    antenna.history[2] = antenna.history[1];
    antenna.history[1] = antenna.history[0];
    antenna.history[0] = p[a];
    floor_before[a] = int(antenna.noise >> 16);
    seen.enable[a] = enable;
    seen.count[a] = antenna.count;
    seen.warm[a] = enable && antenna.count >= WARM_UP;
    seen.above[a] = seen.warm[a] && s[a] > floor_before[a] + config.ramp_delta;
    seen.low[a] = s[a] <= floor_before[a] + (config.ramp_delta >> 1);
    seen.valid[a] = seen.warm[a] && floor_before[a] >= FLOOR_MIN;
  }
  const bool warm = seen.warm[ANTENNA_A] || seen.warm[ANTENNA_B];
  const bool above = seen.above[ANTENNA_A] || seen.above[ANTENNA_B];
  bool low = true;
  for (int a = 0; a < NUM_ANTENNAS; a++) low = low && (seen.low[a] || !seen.warm[a]);

  // squelch on the enabled antennas, warm or not
  bool open_level = false, close_level = true;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    if (!seen.enable[a]) continue;
    open_level = open_level || s[a] >= config.squelch_open;
    close_level = close_level && s[a] < config.squelch_close;
  }
  if (!st.squelch) {
    if (open_level) {
      st.squelch = true;
      st.below = 0;
    }
  } else if (close_level) {
    st.below = std::min(st.below + 1, COUNTER_MAX);
    if (st.below >= std::max(config.squelch_hang, 1)) {
      st.squelch = false;
      st.below = 0;
    }
  } else {
    st.below = 0;
  }
  st.quiet = st.squelch ? 0 : std::min(st.quiet + 1, COUNTER_MAX);

  // noise floor of each antenna
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    AntennaState& antenna = st.antenna[a];
    if (!seen.enable[a]) continue;
    const int n = antenna.count;
    if (n >= SEED_START && n < WARM_UP) {
      antenna.noise += uint32_t(p[a]) << 10;
    } else if (n >= WARM_UP && !st.squelch) {
      int shift = config.noise_shift;
      if (seen.above[a]) shift += 4;
      const int64_t difference = (int64_t(s[a]) << 16) - int64_t(antenna.noise);
      antenna.noise = uint32_t(int64_t(antenna.noise) + (difference >> shift));
    }
    antenna.count = std::min(n + 1, WARM_UP);
  }

  // ramp after a calm spell or a frame's release, and arming
  const bool ended = st.after_frame || (st.release_pending && st.release_frame);
  const bool held = st.armed && (!frame_open || st.bridged);
  const bool ramp = above && st.calm == CALM_SPELL;
  // The ramp waits, armed and with its spell kept, while a header check is due. The frame sync has not yet
  // seen this sample's symbols, and a lock on them must not be closed by the burst start.
  const bool fire = held && ramp && !header_due;
  const bool wait = held && ramp && header_due;
  const bool rise_at_open = st.armed && frame_open && !st.bridged && ramp;
  if (!warm) {
    st.calm = CALM_SPELL;
  } else if (above && !wait) {
    st.calm = 0;
  } else if (ended) {
    st.calm = CALM_SPELL;
  } else if (low) {
    st.calm = std::min(st.calm + 1, CALM_SPELL);
  } else if (st.calm < CALM_SPELL) {
    st.calm = 0;
  }
  const bool arm_rule = !frame_open ? (!st.squelch || st.release_pending) : st.quiet >= std::max(config.bridge_time, 1);
  st.armed = fire ? false : (held || (warm && arm_rule));
  st.bridged = frame_open && st.armed;
  st.after_frame = ended && above && !fire;
  st.release_pending = false;
  st.release_frame = false;
  st.frame_seen = frame_open;

  // a disabled antenna leaves no state behind
  for (int a = 0; a < NUM_ANTENNAS; a++)
    if (!seen.enable[a]) st.antenna[a] = AntennaState{};

  for (int a = 0; a < NUM_ANTENNAS; a++) {
    seen.power[a] = p[a];
    seen.short_term[a] = s[a];
    seen.floor[a] = floor_before[a];
    seen.noise[a] = st.antenna[a].noise;
  }
  seen.warm_any = warm;
  seen.above_any = above;
  seen.low_all = low;
  seen.squelch = st.squelch;
  seen.armed = st.armed;
  seen.calm = st.calm;
  seen.fire = fire;
  seen.wait = wait;
  seen.rise_at_open = rise_at_open;
  if (fire) {
    seen.weights = decide_weights(seen.warm, floor_before, seen.above);
    start.channel = sample.channel;
    start.period = sample.period;
    start.weights = seen.weights;
  }
  last = seen;
  return fire;
}

}  // namespace lrx
