// Reference model of the detector, written from the Detector section of the design specification
#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>

#include "lrx_cordic_model.h"

namespace lrx_model {

constexpr int kAntennas = 2;

struct Lane {
  int exponent = 0;
  int i = 0;
  int q = 0;
};

// Antenna a takes part when bit a of mask is set, the shifted antenna gets 2**-shift
struct Weights {
  int mask = 1;
  int shifted = 0;
  int shift = 0;
  bool operator==(const Weights &other) const {
    return mask == other.mask && shifted == other.shifted && shift == other.shift;
  }
};

struct Symbol {
  int channel = 0;
  bool burst_start = false;
  int period = 0;
  std::array<Lane, kAntennas> lane{};
  int timing = 0;
  std::array<int, kAntennas> power{};
  Weights weights;
};

struct Decision {
  int channel = 0;
  bool burst_start = false;
  int period = 0;
  int bits = 0;
  int margin = 0;
  bool margin_up = false;
  int diff_phase = 0;
  int frequency = 0;
  int timing = 0;
  std::array<int, kAntennas> power{};
  Weights weights;
  // Model-only: branch step taken by the unwrapping, in sectors
  int unwrap_step = 0;
  int raw_estimate = 0;
};

inline int64_t arith_shift_right(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value - 1) >> shift) - 1;
}

// Smallest two's complement width holding value
inline int signed_width(int64_t value) {
  uint64_t magnitude = value < 0 ? uint64_t(-(value + 1)) : uint64_t(value);
  int width = 1;
  while (magnitude) {
    width++;
    magnitude >>= 1;
  }
  return width;
}

inline void scale_to(int64_t &x, int64_t &y, int width) {
  const int wide = std::max(signed_width(x), signed_width(y));
  const int shift = wide - width;
  if (shift >= 0) {
    x = arith_shift_right(x, shift);
    y = arith_shift_right(y, shift);
  } else {
    x = x * (int64_t(1) << -shift);
    y = y * (int64_t(1) << -shift);
  }
}

inline int round_away(double value) {
  return value >= 0 ? int(std::floor(value + 0.5)) : -int(std::floor(-value + 0.5));
}

inline int gray_of_sector(int sector) { return sector ^ (sector >> 1); }

// Distance of the corrected angle c to the nearer sector edge, in steps of 256 up to 15, and whether
// that edge is the one towards the next sector (Design specification, section Erasure decoding)
inline void sector_margin(int corrected, int &margin, bool &up) {
  const int a = (corrected + 4096) & 0xFFFF;
  const int o = a % 8192;
  up = o >= 4096;
  const int e = up ? 8192 - o : o;
  margin = std::min(15, e >> 8);
}

class DetectorModel {
 public:
  static constexpr int kChannels = 16;
  static constexpr int kWindow = 32;

  DetectorModel() {
    for (int r = 0; r < 64; r++) {
      rotor_cos_[r] = round_away(2047.0 * std::cos(2.0 * M_PI * r / 64.0));
      rotor_sin_[r] = round_away(2047.0 * std::sin(2.0 * M_PI * r / 64.0));
    }
    reset();
  }

  void reset() {
    for (int c = 0; c < kChannels; c++) clear_channel(c);
  }

  void clear_channel(int c) {
    Channel &state = channels_[c];
    state.stored = false;
    state.position = 0;
    state.fill = 0;
    state.sum_x = 0;
    state.sum_y = 0;
    state.estimate = 0;
  }

  Decision process(const Symbol &symbol) {
    Channel &state = channels_[symbol.channel];

    // Each antenna's product against its own reference and the product's scale
    // t = e + eref - shift, then every product in the mask is aligned to the
    // largest scale and summed
    const bool fresh = symbol.burst_start || !state.stored;
    int64_t product_i[kAntennas];
    int64_t product_q[kAntennas];
    int scale[kAntennas];
    for (int a = 0; a < kAntennas; a++) {
      const Lane reference = fresh ? Lane{0, 16384, 0} : state.previous[a];
      const Lane &lane = symbol.lane[a];
      product_i[a] = int64_t(lane.i) * reference.i + int64_t(lane.q) * reference.q;
      product_q[a] = int64_t(lane.q) * reference.i - int64_t(lane.i) * reference.q;
      const int shift = symbol.weights.shifted == a ? symbol.weights.shift : 0;
      scale[a] = lane.exponent + reference.exponent - shift;
    }
    for (int a = 0; a < kAntennas; a++) state.previous[a] = symbol.lane[a];
    state.stored = true;

    int top = -1000;
    for (int a = 0; a < kAntennas; a++)
      if (symbol.weights.mask >> a & 1) top = std::max(top, scale[a]);
    int64_t z_i = 0;
    int64_t z_q = 0;
    for (int a = 0; a < kAntennas; a++) {
      if (!(symbol.weights.mask >> a & 1)) continue;
      z_i += arith_shift_right(product_i[a], top - scale[a]);
      z_q += arith_shift_right(product_q[a], top - scale[a]);
    }
    last_product_i_ = z_i;
    last_product_q_ = z_q;
    scale_to(z_i, z_q, 18);
    const int theta = cordic_angle(z_i, z_q);

    if (symbol.burst_start) {
      state.sum_x = 0;
      state.sum_y = 0;
      state.position = 0;
      state.fill = 0;
    } else {
      const int rotor = int(arith_shift_right(theta + 64, 7) & 63);
      if (state.fill == kWindow) {
        state.sum_x -= rotor_cos_[state.history[state.position]];
        state.sum_y -= rotor_sin_[state.history[state.position]];
      }
      state.sum_x += rotor_cos_[rotor];
      state.sum_y += rotor_sin_[rotor];
      state.history[state.position] = rotor;
      state.position = (state.position + 1) % kWindow;
      state.fill = std::min(state.fill + 1, kWindow);
    }

    int64_t w_x = state.sum_x;
    int64_t w_y = state.sum_y;
    scale_to(w_x, w_y, 18);
    const int psi = cordic_angle(w_x, w_y);
    const int raw = int(arith_shift_right(psi, 3));

    const int previous = symbol.burst_start ? 0 : state.estimate;
    const int step = int(wrap_signed(raw - previous, 13));
    const int unwrapped = int(wrap_signed(previous + step, 16));
    state.estimate = symbol.burst_start ? 0 : unwrapped;

    const int corrected = int(wrap_signed(theta - previous, 16));
    const int sector = ((corrected + 4096) & 0xFFFF) >> 13;

    Decision decision;
    decision.channel = symbol.channel;
    decision.burst_start = symbol.burst_start;
    decision.period = symbol.period;
    decision.bits = gray_of_sector(sector);
    sector_margin(corrected, decision.margin, decision.margin_up);
    decision.diff_phase = theta;
    decision.frequency = previous;
    decision.timing = symbol.timing;
    decision.power = symbol.power;
    decision.weights = symbol.weights;
    decision.raw_estimate = raw;
    decision.unwrap_step = int(wrap_signed(unwrapped - raw, 16)) / 8192;
    return decision;
  }

  int estimate(int channel) const { return channels_[channel].estimate; }
  // Combined product of the last symbol, before the scaling to the CORDIC
  int64_t last_product_i() const { return last_product_i_; }
  int64_t last_product_q() const { return last_product_q_; }

 private:
  struct Channel {
    bool stored = false;
    Lane previous[kAntennas];
    int history[kWindow] = {};
    int position = 0;
    int fill = 0;
    int64_t sum_x = 0;
    int64_t sum_y = 0;
    int estimate = 0;
  };

  Channel channels_[kChannels];
  int rotor_cos_[64];
  int rotor_sin_[64];
  int64_t last_product_i_ = 0;
  int64_t last_product_q_ = 0;
};

}  // namespace lrx_model
