// Detector: differential angle, eighth-power frequency window, unwrapping, sector decision
#include <algorithm>
#include <climits>
#include <cmath>

#include "lrx_model.h"

namespace lrx {

namespace {

constexpr int CORDIC_IN_W = 18;
constexpr int WINDOW = 32;
constexpr int REFERENCE = 16384;

int round_away(double value) { return int(std::floor(std::fabs(value) + 0.5)) * (value >= 0 ? 1 : -1); }

struct RotorTable {
  std::array<int, ROTOR_ENTRIES> cosine{}, sine{};
  RotorTable() {
    for (int r = 0; r < ROTOR_ENTRIES; r++) {
      const double angle = 2.0 * M_PI * r / ROTOR_ENTRIES;
      cosine[r] = round_away(2047.0 * std::cos(angle));
      sine[r] = round_away(2047.0 * std::sin(angle));
    }
  }
};

const RotorTable rotor;

int scaled_angle(int64_t x, int64_t y) {
  const int shift = std::max(signed_width(x), signed_width(y)) - CORDIC_IN_W;
  if (shift >= 0) return cordic_angle(x >> shift, y >> shift);
  return cordic_angle(x * (int64_t(1) << -shift), y * (int64_t(1) << -shift));
}

}  // namespace

int unwrap_estimate(int previous, int raw) {
  return int(wrap_signed(previous + wrap_signed(raw - previous, 13), 16));
}

void combine_products(const std::array<Lane, NUM_ANTENNAS>& symbol, const std::array<Lane, NUM_ANTENNAS>& reference,
                      const Weights& weights, int64_t& zi, int64_t& zq) {
  std::array<int64_t, NUM_ANTENNAS> zi_a{}, zq_a{};
  std::array<int, NUM_ANTENNAS> scale{};
  int top = INT32_MIN;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    const int shift = weights.shift_of(a);
    if (shift < 0) continue;
    const Lane& s = symbol[a];
    const Lane& r = reference[a];
    zi_a[a] = int64_t(s.i) * r.i + int64_t(s.q) * r.q;
    zq_a[a] = int64_t(s.q) * r.i - int64_t(s.i) * r.q;
    scale[a] = s.exponent + r.exponent - shift;
    top = std::max(top, scale[a]);
  }
  zi = 0;
  zq = 0;
  for (int a = 0; a < NUM_ANTENNAS; a++) {
    if (weights.shift_of(a) < 0) continue;
    zi += zi_a[a] >> (top - scale[a]);
    zq += zq_a[a] >> (top - scale[a]);
  }
}

SectorDecision decide_sector(int corrected) {
  SectorDecision decision;
  const int a = (corrected + 4096) & 0xFFFF;
  decision.sector = a >> 13;
  const int o = a & 8191;
  decision.up = o >= 4096;
  decision.distance = decision.up ? 8192 - o : o;
  decision.margin = std::min(REL_MAX, decision.distance >> MARGIN_STEP_LOG2);
  return decision;
}

int weak_gray_bit(int sector, bool up) {
  const int changed = SECTOR_TO_GRAY[sector & 7] ^ SECTOR_TO_GRAY[(sector + (up ? 1 : 7)) & 7];
  return changed == 4 ? 2 : changed == 2 ? 1 : 0;
}

int rotor_cos(int index) { return rotor.cosine[index]; }
int rotor_sin(int index) { return rotor.sine[index]; }

void Detector::reset() {
  for (auto& state : state_) state = State{};
}

Decision Detector::push(const Symbol& symbol) {
  State& st = state_[symbol.channel];
  const bool fresh = symbol.burst_start || !st.stored;
  std::array<Lane, NUM_ANTENNAS> reference = st.previous;
  if (fresh) reference.fill(Lane{0, REFERENCE, 0});
  int64_t zi = 0, zq = 0;
  combine_products(symbol.lane, reference, symbol.weights, zi, zq);
  const int theta = scaled_angle(zi, zq);
  st.previous = symbol.lane;
  st.stored = true;

  const int frequency = symbol.burst_start ? 0 : st.fprev;
  if (symbol.burst_start) {
    st.sx = st.sy = 0;
    st.pos = st.fill = 0;
    st.fprev = 0;
  } else {
    const int r = ((theta + 64) >> 7) & (ROTOR_ENTRIES - 1);
    if (st.fill == WINDOW) {
      st.sx -= rotor.cosine[st.history[st.pos]];
      st.sy -= rotor.sine[st.history[st.pos]];
    }
    st.sx += rotor.cosine[r];
    st.sy += rotor.sine[r];
    st.history[st.pos] = uint8_t(r);
    st.pos = (st.pos + 1) % WINDOW;
    st.fill = std::min(st.fill + 1, WINDOW);
    const int psi = scaled_angle(st.sx, st.sy);
    const int raw = psi >> 3;
    st.fprev = unwrap_estimate(st.fprev, raw);
  }

  const int corrected = int(wrap_signed(theta - frequency, 16));
  const SectorDecision sector = decide_sector(corrected);

  Decision decision;
  decision.channel = symbol.channel;
  decision.burst_start = symbol.burst_start;
  decision.period = symbol.period;
  decision.bits = SECTOR_TO_GRAY[sector.sector];
  decision.margin = sector.margin;
  decision.margin_up = sector.up;
  decision.diff_phase = theta;
  decision.frequency = frequency;
  decision.timing = symbol.timing;
  decision.power = symbol.power;
  decision.weights = symbol.weights;
  return decision;
}

}  // namespace lrx
