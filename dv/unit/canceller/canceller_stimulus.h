// Symbol streams and boundary samples for the canceller testbench
#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <functional>
#include <limits>
#include <map>
#include <random>
#include <vector>

#include "lrx_model.h"

namespace canceller {

constexpr int kChannels = 16;
constexpr int kAntennas = 2;
constexpr int kTaps = 48;
constexpr int kLead = 40;
constexpr int kDelay = 48;
constexpr int kSlots = 16;
constexpr int kReadyLag = 4;
constexpr int kReplayWait = 8;
constexpr int kAcquisition = 96;
constexpr int kBlock = 16;
constexpr int kMaxSlip = 2;
constexpr int64_t kNever = std::numeric_limits<int64_t>::max() / 4;

using Lanes = std::array<lrx::Lane, kAntennas>;
using Complex = std::complex<double>;

inline int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  return (value % divisor != 0 && (value < 0) != (divisor < 0)) ? quotient - 1 : quotient;
}

inline int clamp_int(double value, int low, int high) {
  return (int)std::clamp(std::nearbyint(value), (double)low, (double)high);
}

// One symbol as the timing unit delivers it, with its unwrapped positions
struct Token {
  lrx::Symbol symbol;
  int64_t base = 0;
  int64_t nominal = 0;
  int64_t ready = 0;
  int64_t available = 0;  // period of the source sample after which it can be written
  bool run = false;       // written in the quick run after the acquisition
  bool on = false;        // the source transmits at this symbol
  int burst = 0;
  int drift = 0;          // -1 slip, +1 stuff, 0 plain step from the previous symbol
};

// One burst of a source. drift(k, base, slip) gives -1 (slip), +1 (stuff) or 0
// for symbol k >= 1 on its nominal step.
struct Burst {
  int64_t start = 0;
  int64_t silent = kNever;  // base from which the transmitter is off
  double radius = 20000.0;  // symbol mantissa magnitude, up to 32767
  int exponent_low = 0;
  int exponent_high = 3;
  bool antenna_b = true;    // false: the source does not receive antenna B
  double dropout = 0.0;     // chance of a clear squelch bit while transmitting
  std::function<int(int, int64_t, int)> drift;
};

// The timing unit's symbol stream of one channel over a whole case
class Stream {
 public:
  int channel = 0;
  std::vector<Burst> bursts;
  std::vector<Token> tokens;

  int64_t acquired(int burst) const { return bursts[burst].start + kAcquisition; }

  void build(int64_t end, std::mt19937_64& rng) {
    tokens.clear();
    std::sort(bursts.begin(), bursts.end(), [](const Burst& a, const Burst& b) { return a.start < b.start; });
    for (size_t index = 0; index < bursts.size(); index++) {
      const Burst& burst = bursts[index];
      int64_t next = index + 1 < bursts.size() ? bursts[index + 1].start : end;
      int64_t acquisition = burst.start + kAcquisition;
      if (next <= acquisition) continue;
      std::map<int64_t, std::array<int, kAntennas>> exponents;
      int64_t base = burst.start - 16 + (int64_t)(rng() % 4);
      int slip = 0;
      for (int k = 0;; k++) {
        int delta = 0;
        if (k > 0) {
          delta = burst.drift ? burst.drift(k, base + 4, slip) : 0;
          if (std::abs(slip + delta) > kMaxSlip) delta = 0;
          base += 4 + delta;
          slip += delta;
        }
        if (base + 2 > next) break;
        Token token;
        token.base = base;
        token.nominal = base - slip;
        token.drift = delta;
        token.burst = (int)index;
        bool replay = base + kReadyLag < acquisition + kReplayWait;
        token.ready = replay ? acquisition + kReplayWait : base + kReadyLag;
        token.available = std::max(base + 2, acquisition);
        token.run = base + 2 <= acquisition;
        token.on = base < burst.silent;

        lrx::Symbol& symbol = token.symbol;
        symbol.channel = channel;
        symbol.burst_start = k == 0;
        symbol.period = (int)(base & 255);
        symbol.slip = slip;
        symbol.ready = (int)(token.ready & 255);
        symbol.replay = replay;
        std::uniform_real_distribution<double> unit(0.0, 1.0);
        symbol.squelch = token.on && unit(rng) >= burst.dropout;
        symbol.timing = (int)(rng() & 0xFFFF);
        symbol.power = {(int)(rng() % 12000), (int)(rng() % 12000)};
        symbol.weights.mask = 1 + (int)(rng() % 3);
        symbol.weights.shifted = (int)(rng() % 2);
        symbol.weights.shift = (int)(rng() % 8);
        auto block = exponents.find(floor_div(base, kBlock));
        if (block == exponents.end()) {
          std::array<int, kAntennas> pick{};
          for (int& e : pick) e = burst.exponent_low + (int)(rng() % (burst.exponent_high - burst.exponent_low + 1));
          block = exponents.emplace(floor_div(base, kBlock), pick).first;
        }
        int phase = (int)(rng() % 8);
        for (int a = 0; a < kAntennas; a++) {
          if (a == 1 && !burst.antenna_b) continue;
          double magnitude = burst.radius * (0.7 + 0.3 * unit(rng));
          double angle = M_PI * phase / 4.0 + 0.2 * (unit(rng) - 0.5) + a;
          symbol.lane[a].exponent = block->second[a];
          symbol.lane[a].i = clamp_int(magnitude * std::cos(angle), -32768, 32767);
          symbol.lane[a].q = clamp_int(magnitude * std::sin(angle), -32768, 32767);
        }
        tokens.push_back(token);
      }
    }
    by_nominal.clear();
    for (size_t index = 0; index < tokens.size(); index++) by_nominal[tokens[index].nominal].push_back((int)index);
  }

  std::map<int64_t, std::vector<int>> by_nominal;

  // Tokens made available by the source's sample of this period
  std::vector<const Token*> available_at(int64_t period) const {
    std::vector<const Token*> out;
    for (const Token& token : tokens)
      if (token.available == period) out.push_back(&token);
    return out;
  }
};

// Boundary samples of one channel. Raw samples have random mantissas and a
// random exponent per block. Otherwise the channel carries its own noise and
// the leakage of its source's transmitted symbols through a 48-tap filter per
// antenna on the canceller's own tap grid, quantized with a block exponent.
class Signal {
 public:
  bool raw = true;
  int exponent_low = 0;
  int exponent_high = 7;
  int mantissa_bits = 12;
  const Stream* source = nullptr;
  double own = 0.0;   // rms of the channel's own signal
  double leak = 0.0;  // leakage gain relative to the source's symbol magnitude
  std::function<double(int64_t)> own_at;
  std::function<double(int64_t)> leak_at;
  std::array<std::array<Complex, kTaps>, kAntennas> gain{};
  uint64_t seed = 1;

  void random_gain(std::mt19937_64& rng) {
    std::normal_distribution<double> gauss(0.0, 1.0);
    for (auto& lane : gain) {
      double energy = 0.0;
      for (int j = 0; j < kTaps; j++) {
        double envelope = std::exp(-std::pow((j - 24) / 10.0, 2));
        lane[j] = Complex(gauss(rng), gauss(rng)) * envelope;
        energy += std::norm(lane[j]);
      }
      for (Complex& g : lane) g *= std::sqrt(4.0 / energy);
    }
  }

  const Lanes& at(int64_t period) {
    int64_t block = floor_div(period, kBlock);
    auto found = blocks_.find(block);
    if (found == blocks_.end()) found = blocks_.emplace(block, make_block(block)).first;
    return found->second[(size_t)(period - block * kBlock)];
  }

 private:
  std::map<int64_t, std::array<Lanes, kBlock>> blocks_;

  std::array<Lanes, kBlock> make_block(int64_t block) {
    std::mt19937_64 rng(seed * 7919 + (uint64_t)(block * 104729));
    std::array<Lanes, kBlock> out{};
    if (raw) {
      int span = 1 << (mantissa_bits - 1);
      for (int a = 0; a < kAntennas; a++) {
        int exponent = exponent_low + (int)(rng() % (exponent_high - exponent_low + 1));
        for (auto& lanes : out) {
          lanes[a].exponent = exponent;
          lanes[a].i = (int)(rng() % (2 * span)) - span;
          lanes[a].q = (int)(rng() % (2 * span)) - span;
        }
      }
      return out;
    }
    std::normal_distribution<double> gauss(0.0, std::sqrt(0.5));
    std::array<std::array<Complex, kBlock>, kAntennas> value{};
    for (int k = 0; k < kBlock; k++) {
      int64_t n = block * kBlock + k;
      double own_level = own * (own_at ? own_at(n) : 1.0);
      double leak_level = leak * (leak_at ? leak_at(n) : 1.0);
      for (int a = 0; a < kAntennas; a++) {
        value[a][k] = Complex(gauss(rng), gauss(rng)) * own_level;
        if (source == nullptr || leak_level == 0.0) continue;
        auto first = source->by_nominal.upper_bound(n + kLead - kTaps);
        auto last = source->by_nominal.upper_bound(n + kLead);
        for (auto entry = first; entry != last; ++entry) {
          int64_t j = n + kLead - entry->first;
          for (int index : entry->second) {
            const Token& token = source->tokens[(size_t)index];
            if (!token.on) continue;
          const lrx::Lane& y = token.symbol.lane[a];
          Complex symbol = Complex(y.i, y.q) * std::ldexp(1.0, y.exponent);
            value[a][k] += leak_level * gain[a][(size_t)j] * symbol;
          }
        }
      }
    }
    for (int a = 0; a < kAntennas; a++) {
      double peak = 0.0;
      for (const Complex& v : value[a]) peak = std::max({peak, std::fabs(v.real()), std::fabs(v.imag())});
      int exponent = 0;
      while (exponent < 7 && peak / std::ldexp(1.0, exponent) > 2047.0) exponent++;
      for (int k = 0; k < kBlock; k++) {
        out[k][a].exponent = exponent;
        out[k][a].i = clamp_int(value[a][k].real() / std::ldexp(1.0, exponent), -2048, 2047);
        out[k][a].q = clamp_int(value[a][k].imag() / std::ldexp(1.0, exponent), -2048, 2047);
      }
    }
    return out;
  }
};

}  // namespace canceller
