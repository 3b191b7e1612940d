// Burst detector testbench: events, weights and squelch states on both antennas
// checked against the bit-true model and a reference written from the design
#include <verilated.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../model/lrx_model.h"
#include "../../model/lrx_tables.h"
#include "Vlrx_burst_detect.h"
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

namespace {

constexpr int kChannels = 16;
constexpr int kAntennas = 2;
constexpr int kLaneBits = 35;
constexpr int kFloorMin = 256;
constexpr int kWeightCap = 7;
constexpr int kSpacing = 40;
constexpr int kEventLatency = 7;
constexpr int kEvalCycle = 6;  // cycles after i_valid in which the state is written
constexpr int kEvalDelay = 6;  // the evaluation cycle, counted from the i_valid cycle
constexpr uint64_t kWatchdog = 50000000;
constexpr int kSeedStart = 64;
constexpr int kWarmUp = 128;
constexpr int kCalmSamples = 16;
constexpr int kBridgeEdgeFade = 130;  // first fade of the bridge_edge sweep, in samples

int failures = 0;

void fail(const std::string &msg) {
  if (failures < 20) std::printf("FAIL: %s\n", msg.c_str());
  failures++;
}

struct Config {
  int ramp_delta = 0x4C0;
  int squelch_open = 0x1000;
  int squelch_close = 0xE00;
  int squelch_hang = 16;
  int bridge_time = 256;
  int noise_shift = 8;
};

struct Sample {
  int exponent = 0;
  int i = 0;
  int q = 0;
};

// Figures of one antenna at a sample, before the sample's floor update
struct LaneFigures {
  int floor = 0;
  bool warm = false;
  bool above = false;
};

// Weights of the design specification (Two-antenna diversity, Weights) from
// the floors before the firing sample's update and the ramps that fired
lrx::Weights spec_weights(const LaneFigures *lane) {
  lrx::Weights weights;
  bool valid[kAntennas];
  for (int a = 0; a < kAntennas; a++) valid[a] = lane[a].warm && lane[a].floor >= kFloorMin;
  weights.shifted = 0;
  weights.shift = 0;
  if (valid[0] && valid[1]) {
    int d = (std::abs(lane[0].floor - lane[1].floor) + 128) >> 8;
    int noisier = lane[1].floor >= lane[0].floor ? 1 : 0;
    int quieter = 1 - noisier;
    weights.shifted = noisier;
    if (d <= kWeightCap) {
      weights.mask = 3;
      weights.shift = d;
    } else {
      // Beyond the cap one antenna alone: the quieter if its ramp fired, else the noisier
      weights.mask = 1 << (lane[quieter].above ? quieter : noisier);
    }
  } else if (valid[0] || valid[1]) {
    weights.mask = valid[0] ? 1 : 2;
  } else {
    weights.mask = (lane[1].above ? 2 : 0) | (lane[0].above ? 1 : 0);
  }
  return weights;
}

// Reference of one channel, written from the design specification
struct AntennaModel {
  int history[3] = {0, 0, 0};
  uint32_t acc = 0;
  int count = 0;
};

struct ChannelModel {
  AntennaModel antenna[kAntennas];
  bool squelch = false;
  int below = 0;
  int quiet = 0;
  bool armed = false;
  bool bridged = false;  // armed while the frame was open
  int calm = 0;
  bool release_pending = false;
  bool release_frame = false;  // the pending release ends a frame
  bool frame_seen = false;     // frame_open of the previous sample
  bool after_frame = false;
  // Figures of the last sample, for the scenario statistics (floor of antenna A)
  int last_floor = 0;
  bool last_above = false;
  bool last_low = false;
  bool last_wait = false;          // the ramp waited for a header check
  bool last_rise_at_open = false;  // an arming from outside the frame met a ramp on an open frame
  LaneFigures last_lane[kAntennas];  // both antennas at the last sample

  static int log_power(const Sample &s) {
    uint64_t p = (uint64_t)((int64_t)s.i * s.i + (int64_t)s.q * s.q);
    if (p == 0) return 0;
    int k = 63 - __builtin_clzll(p);
    int f = (int)(((p << 8) >> k) & 0xFF);
    return 256 * (k + 2 * s.exponent) + f;
  }

  // A release pulse; seen tells whether the channel's frame was open between
  // its previous sample and the pulse
  void release(bool seen) {
    release_pending = true;
    release_frame = release_frame || seen;
  }

  // One sample on both lanes with the effective enables (bit a for antenna a).
  // Returns true when the sample fires, with the burst's weights.
  bool step(const Sample *sample, const Config &cfg, unsigned enabled, bool frame_open, bool header_due,
            lrx::Weights &weights) {
    int p[kAntennas], s[kAntennas], floor_now[kAntennas], count[kAntennas];
    bool on[kAntennas], warm_a[kAntennas], above_a[kAntennas], low_a[kAntennas];
    for (int a = 0; a < kAntennas; a++) {
      on[a] = (enabled >> a) & 1;
      AntennaModel &m = antenna[a];
      if (!on[a]) m = AntennaModel();
      p[a] = log_power(sample[a]);
      s[a] = (p[a] + m.history[0] + m.history[1] + m.history[2]) >> 2;
      m.history[2] = m.history[1];
      m.history[1] = m.history[0];
      m.history[0] = p[a];
      count[a] = m.count;
      floor_now[a] = (int)(m.acc >> 16);
      warm_a[a] = on[a] && count[a] >= kWarmUp;
      above_a[a] = warm_a[a] && s[a] > floor_now[a] + cfg.ramp_delta;
      low_a[a] = s[a] <= floor_now[a] + (cfg.ramp_delta >> 1);
    }
    bool warm = warm_a[0] || warm_a[1];
    bool above = above_a[0] || above_a[1];
    bool low = (low_a[0] || !warm_a[0]) && (low_a[1] || !warm_a[1]);
    bool open_level = (on[0] && s[0] >= cfg.squelch_open) || (on[1] && s[1] >= cfg.squelch_open);
    bool close_level = (!on[0] || s[0] < cfg.squelch_close) && (!on[1] || s[1] < cfg.squelch_close);

    // Squelch
    if (!squelch) {
      if (open_level) {
        squelch = true;
        below = 0;
      }
    } else if (close_level) {
      below = std::min(below + 1, 65535);
      if (below >= std::max(cfg.squelch_hang, 1)) {
        squelch = false;
        below = 0;
      }
    } else {
      below = 0;
    }
    quiet = squelch ? 0 : std::min(quiet + 1, 65535);

    // Ramp and arming
    bool primed = calm == kCalmSamples;
    bool held = armed && (!frame_open || bridged);
    bool ramp = held && above && primed;
    bool fire = ramp && !header_due;
    bool wait = ramp && header_due;
    last_wait = wait;
    last_rise_at_open = armed && frame_open && !bridged && above && primed;
    bool after_now = after_frame || (release_pending && release_frame);
    if (!warm) {
      calm = kCalmSamples;
    } else if (above && !wait) {
      calm = 0;
    } else if (after_now) {
      calm = kCalmSamples;
    } else if (low) {
      calm = std::min(calm + 1, kCalmSamples);
    } else if (!primed) {
      calm = 0;
    }
    bool rule = !frame_open ? (!squelch || release_pending) : quiet >= std::max(cfg.bridge_time, 1);
    armed = fire ? false : (held || (warm && rule));
    bridged = frame_open && armed;
    after_frame = after_now && above && !fire;
    release_pending = false;
    release_frame = false;
    frame_seen = frame_open;
    last_floor = floor_now[0];
    last_above = above;
    last_low = low;
    for (int a = 0; a < kAntennas; a++) last_lane[a] = {floor_now[a], warm_a[a], above_a[a]};

    // Noise floors: seeded from the mean log power of samples 64 to 127
    for (int a = 0; a < kAntennas; a++) {
      AntennaModel &m = antenna[a];
      if (!on[a]) {
        m = AntennaModel();
        continue;
      }
      int n = count[a];
      if (n < kSeedStart) {
      } else if (n < kWarmUp) {
        m.acc += (uint32_t)p[a] << 10;
      } else if (!squelch) {
        int sh = cfg.noise_shift;
        if (above_a[a]) sh += 4;
        int64_t diff = ((int64_t)s[a] << 16) - (int64_t)m.acc;
        m.acc = (uint32_t)((int64_t)m.acc + (diff >> sh));
      }
      m.count = std::min(n + 1, kWarmUp);
    }

    // Weights from the floors before this sample's update
    if (fire) weights = spec_weights(last_lane);
    return fire;
  }

  // Antenna A alone, as in release 1.0
  bool step(const Sample &sample, const Config &cfg, bool frame_open) {
    Sample lanes[kAntennas] = {sample, Sample()};
    lrx::Weights weights;
    return step(lanes, cfg, 1, frame_open, false, weights);
  }
};

// Matched-filter-like complex noise: white Gaussian through a raised cosine
std::vector<std::pair<double, double>> shaped_noise(int64_t length, double rms, std::mt19937_64 &rng) {
  std::normal_distribution<double> gauss(0.0, 1.0);
  const int taps = 33;
  std::vector<double> h(taps);
  double energy = 0.0;
  for (int k = 0; k < taps; k++) {
    double t = (k - 16) / 4.0;
    double v;
    if (std::fabs(t) < 1e-9) {
      v = 1.0;
    } else {
      double d = 1.0 - 4.0 * 0.36 * t * t;
      double sinc = std::sin(M_PI * t) / (M_PI * t);
      v = std::fabs(d) < 1e-9 ? M_PI / 4.0 * sinc : sinc * std::cos(M_PI * 0.6 * t) / d;
    }
    h[k] = v;
    energy += v * v;
  }
  std::vector<double> wr(length + taps), wi(length + taps);
  for (auto &x : wr) x = gauss(rng);
  for (auto &x : wi) x = gauss(rng);
  std::vector<std::pair<double, double>> out(length);
  double scale = rms / std::sqrt(2.0 * energy);
  for (int64_t n = 0; n < length; n++) {
    double r = 0, q = 0;
    for (int k = 0; k < taps; k++) {
      r += h[k] * wr[n + k];
      q += h[k] * wi[n + k];
    }
    out[n] = {r * scale, q * scale};
  }
  return out;
}

std::vector<Sample> quantize(const std::vector<std::pair<double, double>> &x) {
  std::vector<Sample> out(x.size());
  for (size_t block = 0; block < x.size(); block += 16) {
    double peak = 0;
    size_t end = std::min(x.size(), block + 16);
    for (size_t n = block; n < end; n++) peak = std::max({peak, std::fabs(x[n].first), std::fabs(x[n].second)});
    int e = 0;
    while (e < 7 && peak / std::ldexp(1.0, e) >= 32767.0) e++;
    for (size_t n = block; n < end; n++) {
      auto quant = [&](double v) {
        return (int)std::clamp(std::nearbyint(v / std::ldexp(1.0, e)), -32768.0, 32767.0);
      };
      out[n] = {e, quant(x[n].first), quant(x[n].second)};
    }
  }
  return out;
}

// A burst: constant-envelope random-phase samples with a 4-symbol ramp
void add_burst(std::vector<std::pair<double, double>> &x, int64_t start, int64_t length, double amplitude,
               std::mt19937_64 &rng) {
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  for (int64_t n = start; n < std::min<int64_t>((int64_t)x.size(), start + length); n++) {
    double ramp = std::min(1.0, (n - start + 1) / 16.0);
    double a = amplitude * ramp * (0.8 + 0.2 * std::cos(M_PI * (n % 4) / 2.0));
    double ph = phase(rng);
    x[n].first += a * std::cos(ph);
    x[n].second += a * std::sin(ph);
  }
}

// Matched filter of the Design specification for exponent-0 input, starting
// from an empty history
class MatchedFilter {
 public:
  Sample push(int i, int q) {
    history_.push_back({i, q});
    int64_t acc_i = 0;
    int64_t acc_q = 0;
    int filled = (int)history_.size();
    for (int k = 0; k < (int)lrx::MF_COEF.size() && k < filled; k++) {
      acc_i += (int64_t)lrx::MF_COEF[k] * history_[filled - 1 - k].first;
      acc_q += (int64_t)lrx::MF_COEF[k] * history_[filled - 1 - k].second;
    }
    auto round = [](int64_t acc) { return (int)std::clamp<int64_t>((acc + 8192) >> 14, -32768, 32767); };
    return {0, round(acc_i), round(acc_q)};
  }

 private:
  std::vector<std::pair<int, int>> history_;
};

int cf_mantissa(double v) { return (int)std::clamp(std::nearbyint(v), -2048.0, 2047.0); }

// Channel-filter samples through the matched filter. The filter restarts at
// every index in restarts, and the front end's 16 zero periods follow a
// restart when with_zeros is set.
std::vector<Sample> through_matched_filter(const std::vector<std::pair<double, double>> &cf, double noise_rms,
                                           const std::vector<int64_t> &restarts, bool with_zeros,
                                           std::mt19937_64 &rng) {
  std::normal_distribution<double> gauss(0.0, noise_rms / std::sqrt(2.0));
  std::vector<Sample> out(cf.size());
  MatchedFilter filter;
  int64_t since_restart = 0;
  for (size_t n = 0; n < cf.size(); n++) {
    if (std::find(restarts.begin(), restarts.end(), (int64_t)n) != restarts.end()) {
      filter = MatchedFilter();
      since_restart = 0;
    }
    double re = cf[n].first + gauss(rng);
    double im = cf[n].second + gauss(rng);
    if (with_zeros && since_restart < 16) re = im = 0.0;
    out[n] = filter.push(cf_mantissa(re), cf_mantissa(im));
    since_restart++;
  }
  return out;
}

// A frame-like burst at the channel-filter boundary: the four ramp symbols of
// the frame format, then random D8PSK symbols, shaped by the matched filter
// pulse. Symbol k is centred on index start + 16 + 4k.
void add_d8psk_burst(std::vector<std::pair<double, double>> &x, int64_t start, int symbols, double amplitude,
                     std::mt19937_64 &rng) {
  double norm = 0.0;
  for (int32_t c : lrx::MF_COEF) norm += (double)c * c;
  norm = std::sqrt(norm);
  int phase = (int)(rng() % 8);
  for (int k = 0; k < symbols; k++) {
    double level = k < 4 ? std::pow(std::sin(M_PI * (k + 1) / 8.0), 2) : 1.0;
    if (k >= 4) phase = (phase + (int)(rng() % 8)) % 8;
    double re = amplitude * level * std::cos(M_PI * phase / 4.0);
    double im = amplitude * level * std::sin(M_PI * phase / 4.0);
    for (int j = 0; j < (int)lrx::MF_COEF.size(); j++) {
      int64_t n = start + 4 * k + j;
      if (n >= (int64_t)x.size()) break;
      x[n].first += re * lrx::MF_COEF[j] / norm;
      x[n].second += im * lrx::MF_COEF[j] / norm;
    }
  }
}

struct Event {
  int channel;
  int period;
  lrx::Weights weights;
  int64_t sample;
};

// A fire of the reference with both antennas' figures at the firing sample
struct Fired {
  int channel;
  int64_t sample;
  LaneFigures lane[kAntennas];
};

using Word = unsigned __int128;

// An antenna enable change on one channel, placed offset cycles from the
// i_valid cycle of the channel's given sample (negative is before it). It
// holds from then on. antennas is bit a for antenna a.
struct Switch {
  int channel;
  int64_t sample;
  int offset;
  unsigned antennas;
  uint64_t cycle = 0;
  bool scheduled = false;
};

std::string describe(const lrx::Weights &w) {
  char text[64];
  std::snprintf(text, sizeof text, "mask %d shifted %c shift %d", w.mask, w.shifted ? 'B' : 'A', w.shift);
  return text;
}

class Bench {
 public:
  Config cfg;
  uint32_t enable = 0;
  std::vector<Sample> signal[kChannels];
  // Antenna B input (zero where empty) and the ANT_ENABLE fields per sample
  std::vector<Sample> signal_b[kChannels];
  std::function<std::array<uint16_t, kAntennas>(int64_t)> antenna_at = [](int64_t) {
    return std::array<uint16_t, kAntennas>{0xFFFF, 0};
  };
  // Test-driven frame sync: frame_open(channel, sample), header_due(channel,
  // sample) and release after a sample
  std::function<bool(int, int64_t)> frame_open = [](int, int64_t) { return false; };
  std::function<bool(int, int64_t)> header_due = [](int, int64_t) { return false; };
  std::function<int(int, int64_t)> release_gap = [](int, int64_t) { return -1; };
  std::function<uint32_t(int64_t)> enable_at = nullptr;
  // Samples inside the body of a burst, and the rises across the threshold
  // there that found the channel armed
  std::function<bool(int, int64_t)> body = nullptr;
  int armed_rises = 0;
  // Called after the reference has taken each sample, with the levels it saw
  std::function<void(int, int64_t, const ChannelModel &, bool, bool, bool)> observe = nullptr;
  std::vector<int64_t> resets;
  std::vector<Switch> switches;
  std::vector<Event> got;
  std::vector<Event> want;
  std::vector<Fired> fired;
  int squelch_checks = 0;
  int model_checks = 0;

  Bench(int argc, char **argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    top_ = std::make_unique<Vlrx_burst_detect>(context_.get());
  }

  void apply_config() {
    top_->i_ramp_delta = cfg.ramp_delta;
    top_->i_squelch_open = cfg.squelch_open;
    top_->i_squelch_close = cfg.squelch_close;
    top_->i_squelch_hang = cfg.squelch_hang;
    top_->i_bridge_time = cfg.bridge_time;
    top_->i_noise_shift = cfg.noise_shift;
  }

  void tick() {
    bool moved = false;
    for (Switch &s : switches) {
      if (s.scheduled && s.cycle == cycle_) {
        override_[s.channel] = (int)s.antennas;
        moved = true;
      }
    }
    if (moved) drive_antennas();
    window_ &= top_->i_antenna_enable;
    top_->i_clk = 0;
    top_->eval();
    if (!top_->i_rst_n) {
    } else if (top_->o_burst_start_valid) {
      uint32_t v = top_->o_burst_start;
      lrx::Weights w;
      w.mask = (int)(v >> 4 & 3);
      w.shifted = (int)(v >> 3 & 1);
      w.shift = (int)(v & 7);
      Event e{(int)(v >> 14 & 15), (int)(v >> 6 & 255), w, -1};
      if (cycle_ != last_valid_cycle_ + kEventLatency) fail("burst start not 7 cycles after its sample");
      if (!(top_->o_burst_event & 0x10) || (int)(top_->o_burst_event & 15) != e.channel)
        fail("counter event differs from the burst start");
      e.sample = last_sample_;
      got.push_back(e);
    } else if (top_->o_burst_event & 0x10) {
      // Counter event must follow the burst start
      fail("counter event without a burst start");
    }
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    if (cycle_ > kWatchdog) {
      fail("watchdog");
      finish();
    }
  }

  void reset_dut(int cycles) {
    top_->i_rst_n = 0;
    top_->i_valid = 0;
    top_->i_release = 0;
    for (int c = 0; c < cycles; c++) tick();
    top_->i_rst_n = 1;
    for (auto &m : model_) m = ChannelModel();
    bit_true_.reset();
  }

  void run(int64_t length) {
    apply_config();
    bit_true_.config.ramp_delta = cfg.ramp_delta;
    bit_true_.config.squelch_open = cfg.squelch_open;
    bit_true_.config.squelch_close = cfg.squelch_close;
    bit_true_.config.squelch_hang = cfg.squelch_hang;
    bit_true_.config.bridge_time = cfg.bridge_time;
    bit_true_.config.noise_shift = cfg.noise_shift;
    top_->i_enable = enable;
    top_->i_frame_open = 0;
    top_->i_header_due = 0;
    reset_dut(4);
    if (!switches.empty() && (!resets.empty() || enable_at)) fail("switches need a run without resets or enable changes");
    for (int c = 0; c < kChannels; c++) override_[c] = -1;
    size_t reset_index = 0;
    std::mt19937_64 rng(99);
    std::array<uint16_t, kAntennas> effective{};
    for (int64_t n = 0; n < length; n++) {
      bool after_reset = false;
      if (reset_index < resets.size() && resets[reset_index] == n) {
        reset_index++;
        reset_dut(3);
        after_reset = true;
      }
      if (enable_at) {
        uint32_t next = enable_at(n);
        for (int c = 0; c < kChannels; c++) {
          if ((enable >> c & 1) && !(next >> c & 1)) {
            model_[c] = ChannelModel();
            bit_true_.clear_channel(c);
          }
        }
        enable = next;
        top_->i_enable = enable;
      }
      // Effective antenna enables; a falling one clears that antenna at once
      fields_ = antenna_at(n);
      drive_antennas();
      for (int a = 0; a < kAntennas; a++) {
        uint16_t next = (uint16_t)(top_->i_antenna_enable >> (16 * a));
        for (int c = 0; c < kChannels; c++) {
          if ((effective[a] >> c & 1) && !(next >> c & 1)) model_[c].antenna[a] = AntennaModel();
        }
        effective[a] = next;
      }
      bit_true_.set_antenna_enable(effective);

      for (int c = 0; c < kChannels; c++) {
        if (!(enable >> c & 1)) continue;
        Sample lanes[kAntennas] = {signal[c][n], signal_b[c].empty() ? Sample() : signal_b[c][n]};
        bool open = frame_open(c, n);
        bool due = header_due(c, n);
        uint32_t mask = top_->i_frame_open;
        mask = open ? (mask | 1u << c) : (mask & ~(1u << c));
        top_->i_frame_open = mask;
        mask = top_->i_header_due;
        mask = due ? (mask | 1u << c) : (mask & ~(1u << c));
        top_->i_header_due = mask;
        top_->i_valid = 1;
        drive(c, n, lanes);
        last_valid_cycle_ = cycle_;
        last_sample_ = n;
        schedule(c, n, cycle_);
        window_ = ~0u;
        tick();
        top_->i_valid = 0;
        int gap = after_reset ? kSpacing - 1 : kSpacing - 1 + (int)(rng() % 5);
        after_reset = false;
        std::pair<int, int64_t> next = next_sample(c, n);
        schedule(next.first, next.second, cycle_ + gap);

        // A pulse up to 4 cycles after i_valid is used by this sample, one in
        // the cycle of its evaluation is kept for the next
        int release = release_gap(c, n);
        for (int g = 0; g <= kEvalDelay - 1; g++) {
          if (g == release) top_->i_release = 0x10 | c;
          tick();
          top_->i_release = 0;
        }

        // The sample sees an antenna only if it was enabled from its i_valid
        // cycle to its evaluation
        for (int a = 0; a < kAntennas; a++) {
          bool on = window_ >> (16 * a + c) & 1;
          if ((effective[a] >> c & 1) && !on) model_[c].antenna[a] = AntennaModel();
          effective[a] = on ? (uint16_t)(effective[a] | 1u << c) : (uint16_t)(effective[a] & ~(1u << c));
        }
        bit_true_.set_antenna_enable(effective);

        bool seen_before = model_[c].frame_seen || open;
        if (release >= 0 && release <= 4) {
          model_[c].release(seen_before);
          if (open) bit_true_.frame_open_seen(c);
          bit_true_.release(c);
        }
        unsigned enabled = (effective[0] >> c & 1) | (effective[1] >> c & 1) << 1;
        bool was_armed = model_[c].armed;
        bool was_above = model_[c].last_above;
        lrx::Weights weights;
        bool fire = model_[c].step(lanes, cfg, enabled, open, due, weights);
        lrx::MfSample sample;
        sample.channel = c;
        sample.period = (int)(n & 255);
        for (int a = 0; a < kAntennas; a++) sample.lane[a] = {lanes[a].exponent, lanes[a].i, lanes[a].q};
        lrx::BurstStart start;
        bool model_fire = bit_true_.push(sample, open, due, start);
        cross_check(c, n, fire, weights, model_fire, start);
        if (observe) observe(c, n, model_[c], fire, open, due);
        if (fire) fired.push_back({c, n, {model_[c].last_lane[0], model_[c].last_lane[1]}});
        if (model_fire) want.push_back({c, (int)(n & 255), start.weights, n});
        if (body && body(c, n) && was_armed && model_[c].last_above && !was_above) armed_rises++;
        if (release == 5) {
          model_[c].release(seen_before);
          if (seen_before) bit_true_.frame_open_seen(c);
          bit_true_.release(c);
        }
        if (release > 5) {
          model_[c].release(open);
          bit_true_.release(c);
        }

        for (int g = kEvalDelay; g < gap; g++) {
          if (g == release) top_->i_release = 0x10 | c;
          tick();
          top_->i_release = 0;
          if (g == kEvalCycle) {
            bool rtl = top_->o_squelch_open >> c & 1;
            if (rtl != bit_true_.squelch_open(c)) {
              fail("ch " + std::to_string(c) + " sample " + std::to_string(n) + " squelch " +
                   std::to_string(rtl) + ", bit-true model " + std::to_string(bit_true_.squelch_open(c)));
            }
            squelch_checks++;
          }
        }
      }
    }
    for (int k = 0; k < 20; k++) tick();
    compare();
  }

  // Antenna enables at the ports: the fields of the sample, or a channel's
  // switched value once its switch has come, gated by the channel enables
  void drive_antennas() {
    uint32_t word = 0;
    for (int c = 0; c < kChannels; c++) {
      for (int a = 0; a < kAntennas; a++) {
        bool on = override_[c] >= 0 ? (override_[c] >> a & 1) : (fields_[a] >> c & 1);
        if (on && (enable >> c & 1)) word |= 1u << (16 * a + c);
      }
    }
    top_->i_antenna_enable = word;
  }

  // Places the switches of a sample once its i_valid cycle is known
  void schedule(int c, int64_t n, uint64_t valid_cycle) {
    for (Switch &s : switches) {
      if (s.scheduled || s.channel != c || s.sample != n) continue;
      if ((int64_t)valid_cycle + s.offset < (int64_t)cycle_) {
        fail("ch " + std::to_string(c) + " sample " + std::to_string(n) + ": switch at offset " +
             std::to_string(s.offset) + " lies before the previous sample's gap");
      }
      s.cycle = (uint64_t)((int64_t)valid_cycle + s.offset);
      s.scheduled = true;
    }
  }

  // The sample driven after this one, with the channel enables held
  std::pair<int, int64_t> next_sample(int c, int64_t n) const {
    for (int k = c + 1; k < kChannels; k++)
      if (enable >> k & 1) return {k, n};
    for (int k = 0; k < kChannels; k++)
      if (enable >> k & 1) return {k, n + 1};
    return {-1, n + 1};
  }

  // The reference and the bit-true model must agree on every sample
  void cross_check(int c, int64_t n, bool fire, const lrx::Weights &weights, bool model_fire,
                   const lrx::BurstStart &start) {
    model_checks++;
    std::string where = "ch " + std::to_string(c) + " sample " + std::to_string(n) + ": ";
    if (fire != model_fire) {
      fail(where + "reference fire " + std::to_string(fire) + ", bit-true model " + std::to_string(model_fire));
    } else if (fire && !(weights == start.weights)) {
      fail(where + "reference weights " + describe(weights) + ", bit-true model " + describe(start.weights));
    }
    if (model_[c].squelch != bit_true_.squelch_open(c)) fail(where + "reference and bit-true squelch differ");
    if (model_[c].armed != bit_true_.last.armed || model_[c].calm != bit_true_.last.calm) {
      fail(where + "reference armed " + std::to_string(model_[c].armed) + " calm " + std::to_string(model_[c].calm) +
           ", bit-true model " + std::to_string(bit_true_.last.armed) + " " + std::to_string(bit_true_.last.calm));
    }
    if (model_[c].last_wait != bit_true_.last.wait || model_[c].last_rise_at_open != bit_true_.last.rise_at_open) {
      fail(where + "reference wait " + std::to_string(model_[c].last_wait) + " rise at open " +
           std::to_string(model_[c].last_rise_at_open) + ", bit-true model " + std::to_string(bit_true_.last.wait) +
           " " + std::to_string(bit_true_.last.rise_at_open));
    }
    for (int a = 0; a < kAntennas; a++) {
      if ((int)(model_[c].antenna[a].acc >> 16) != bit_true_.noise_floor(c, a)) {
        fail(where + "antenna " + std::to_string(a) + " floor: reference " +
             std::to_string(model_[c].antenna[a].acc >> 16) + ", bit-true model " +
             std::to_string(bit_true_.noise_floor(c, a)));
      }
    }
  }

  void drive(int c, int64_t n, const Sample *lanes) {
    Word word = 0;
    for (int a = kAntennas - 1; a >= 0; a--) {
      word = (word << kLaneBits) | (Word(lanes[a].exponent & 7) << 32) | (Word((uint16_t)lanes[a].i) << 16) |
             Word((uint16_t)lanes[a].q);
    }
    word |= Word(n & 255) << (kAntennas * kLaneBits);
    word |= Word(c & 15) << (kAntennas * kLaneBits + 8);
    top_->i_sample[0] = (uint32_t)word;
    top_->i_sample[1] = (uint32_t)(word >> 32);
    top_->i_sample[2] = (uint32_t)(word >> 64);
  }

  void compare() {
    size_t count = std::max(got.size(), want.size());
    for (size_t k = 0; k < count; k++) {
      if (k >= got.size()) {
        fail("missing burst start ch " + std::to_string(want[k].channel) + " sample " +
             std::to_string(want[k].sample));
        continue;
      }
      if (k >= want.size()) {
        fail("extra burst start ch " + std::to_string(got[k].channel) + " sample " +
             std::to_string(got[k].sample));
        continue;
      }
      if (got[k].channel != want[k].channel || got[k].period != want[k].period ||
          !(got[k].weights == want[k].weights) || got[k].sample != want[k].sample) {
        fail("burst start " + std::to_string(k) + ": got ch " + std::to_string(got[k].channel) + " sample " +
             std::to_string(got[k].sample) + " " + describe(got[k].weights) + ", bit-true model ch " +
             std::to_string(want[k].channel) + " sample " + std::to_string(want[k].sample) + " " +
             describe(want[k].weights));
      }
    }
  }

  // The reference's figures at a fire, or null if the reference did not fire there
  const Fired *fired_at(int channel, int64_t sample) const {
    for (const Fired &f : fired)
      if (f.channel == channel && f.sample == sample) return &f;
    return nullptr;
  }

  int count_starts(int channel, int64_t from, int64_t to) const {
    int total = 0;
    for (const Event &e : got)
      if (e.channel == channel && e.sample >= from && e.sample < to) total++;
    return total;
  }

  void finish() {
    top_->final();
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    if (failures == 0) {
      std::printf("PASS\n");
      std::exit(0);
    }
    std::printf("FAIL: %d errors\n", failures);
    std::exit(1);
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlrx_burst_detect> top_;
  ChannelModel model_[kChannels];
  lrx::BurstDetect bit_true_;
  uint64_t cycle_ = 0;
  uint64_t last_valid_cycle_ = 0;
  int64_t last_sample_ = 0;
  std::array<uint16_t, kAntennas> fields_{};
  int override_[kChannels];
  uint32_t window_ = ~0u;
};

void expect_count(const Bench &bench, int channel, int64_t from, int64_t to, int expected, const char *what) {
  int count = bench.count_starts(channel, from, to);
  std::printf("  %s: %d burst start(s), expected %d\n", what, count, expected);
  if (count != expected) fail(std::string(what) + ": wrong number of burst starts");
}

}  // namespace

int main(int argc, char **argv) {
  std::string scenario = "ramp";
  uint64_t seed = 1;
  double level = 15.0;
  int ramp = Config().ramp_delta;
  int squelch_offset = 0;
  double es_n0 = 20.0;
  for (int a = 1; a < argc; a++) {
    std::string arg = argv[a];
    if (arg.rfind("+scenario=", 0) == 0) scenario = arg.substr(10);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg.rfind("+level=", 0) == 0) level = std::strtod(arg.c_str() + 7, nullptr);
    if (arg.rfind("+ramp=", 0) == 0) ramp = (int)std::strtol(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+squelch_offset=", 0) == 0) squelch_offset = (int)std::strtol(arg.c_str() + 16, nullptr, 0);
    if (arg.rfind("+es_n0=", 0) == 0) es_n0 = std::strtod(arg.c_str() + 7, nullptr);
  }
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(seed * 1000003 + 11);
  Bench bench(argc, argv);
  const double noise = 40.0;
  const double strong = 4000.0;

  if (scenario == "ramp") {
    // Five channels of random bursts, a channel disabled for a while, random releases
    int64_t length = 3000;
    bench.enable = 0x8A13;
    bench.cfg.squelch_hang = 8 + (int)(rng() % 24);
    for (int c = 0; c < kChannels; c++) {
      auto x = shaped_noise(length, noise, rng);
      int64_t start = 100 + rng() % 200;
      while (start < length - 50) {
        int64_t len = 20 + rng() % 400;
        double amplitude = (rng() % 3 == 0) ? strong / 8.0 : strong * (1 + rng() % 8);
        add_burst(x, start, len, amplitude, rng);
        start += len + 10 + rng() % 300;
      }
      bench.signal[c] = quantize(x);
    }
    std::mt19937_64 release_rng(seed);
    bench.release_gap = [&release_rng](int, int64_t) {
      return (release_rng() % 97 == 0) ? (int)(release_rng() % 30) : -1;
    };
    bench.enable_at = [](int64_t n) -> uint32_t {
      return (n >= 1200 && n < 1500) ? 0x8A13 & ~0x0002u : 0x8A13;
    };
    bench.run(length);
    std::printf("ramp: %zu burst starts, %d squelch checks\n", bench.got.size(), bench.squelch_checks);
    if (bench.got.size() < 10) fail("too few burst starts to be a test");
  } else if (scenario == "bridge") {
    // One channel at the minimum spacing. The frame sync keeps a frame open from
    // the first burst start on. A fade shorter than the bridge time must not
    // start a burst, a longer one must.
    int64_t length = 2400;
    int c = 7;
    bench.enable = 1u << c;
    bench.cfg.bridge_time = 120;
    auto x = shaped_noise(length, noise, rng);
    add_burst(x, 200, 400, strong * 4, rng);    // burst A
    add_burst(x, 660, 400, strong * 4, rng);    // after a fade of 60 samples
    add_burst(x, 1300, 500, strong * 4, rng);   // after a fade of 240 samples
    bench.signal[c] = quantize(x);
    bench.frame_open = [](int, int64_t n) { return n >= 230 && n < 2000; };
    bench.run(length);
    expect_count(bench, c, 150, 260, 1, "ramp of the first burst");
    expect_count(bench, c, 600, 720, 0, "re-rise after a fade shorter than the bridge time");
    expect_count(bench, c, 1250, 1360, 1, "re-rise after a fade longer than the bridge time");
  } else if (scenario == "bridge_edge") {
    // Fades one sample apart across the bridge time, one channel each, so that
    // one channel re-rises with its squelch closed for exactly the bridge time.
    // Every burst start is compared with the model, which holds the edge.
    int64_t length = 2400;
    bench.enable = 0xFFFF;
    bench.cfg.bridge_time = 120;
    for (int c = 0; c < kChannels; c++) {
      auto x = shaped_noise(length, noise, rng);
      add_burst(x, 200, 400, strong * 4, rng);
      add_burst(x, 600 + kBridgeEdgeFade + c, 500, strong * 4, rng);
      bench.signal[c] = quantize(x);
    }
    bench.frame_open = [](int, int64_t n) { return n >= 230 && n < 2000; };
    bench.run(length);
    int restarts = 0;
    for (int c = 0; c < kChannels; c++) {
      for (const auto &event : bench.got) {
        if (event.channel == c && event.sample >= 700 && event.sample < 1100) restarts++;
      }
    }
    std::printf("bridge_edge: %d of %d channels restarted\n", restarts, kChannels);
    if (restarts == 0 || restarts == kChannels) fail("the fades do not straddle the bridge time");
  } else if (scenario == "release") {
    // No frame opens. A long burst with a dip that crosses the ramp threshold but
    // keeps the squelch open: only the release re-arms the channel.
    int64_t length = 2000;
    bench.enable = (1u << 2) | (1u << 12);
    bench.cfg.squelch_hang = 200;
    for (int c : {2, 12}) {
      auto x = shaped_noise(length, noise, rng);
      add_burst(x, 200, 300, strong * 8, rng);
      add_burst(x, 540, 500, strong * 8, rng);  // 40 samples of quiet inside the hang time
      bench.signal[c] = quantize(x);
    }
    bench.release_gap = [](int c, int64_t n) { return (c == 12 && n == 400) ? 9 : -1; };
    bench.run(length);
    expect_count(bench, 2, 150, 260, 1, "first ramp");
    expect_count(bench, 2, 500, 620, 0, "second ramp with the squelch held open, no release");
    expect_count(bench, 12, 150, 260, 1, "first ramp");
    expect_count(bench, 12, 500, 620, 1, "second ramp after a release");
  } else if (scenario == "noise") {
    // Noise only on every channel at the default thresholds
    int64_t length = 6000;
    bench.enable = 0xFFFF;
    for (int c = 0; c < kChannels; c++) bench.signal[c] = quantize(shaped_noise(length, noise * (1 + c % 4), rng));
    bench.run(length);
    std::printf("noise: %zu burst starts in %d channel samples\n", bench.got.size(), 16 * 6000);
    if (!bench.got.empty()) fail("false burst start on noise");
  } else if (scenario == "reset") {
    // Traffic with a reset in the middle of a burst and a sample in the first cycle after it
    int64_t length = 2000;
    bench.enable = 0x0F0F;
    for (int c = 0; c < kChannels; c++) {
      auto x = shaped_noise(length, noise, rng);
      add_burst(x, 150 + 10 * c, 500, strong * 2, rng);
      add_burst(x, 1100 + 10 * c, 300, strong, rng);
      bench.signal[c] = quantize(x);
    }
    bench.resets.push_back(400);
    bench.resets.push_back(1050);
    bench.run(length);
    std::printf("reset: %zu burst starts\n", bench.got.size());
    if (bench.got.size() < 8) fail("too few burst starts to be a test");
  } else if (scenario == "false_start") {
    // White noise at the channel-filter boundary through the matched filter from
    // its empty history, 20,000 samples per channel. Odd channels start with the
    // front end's 16 zero periods, and channel 5 is disabled and enabled again.
    const int64_t length = 20100;
    const int64_t off_from = 10000;
    const int64_t off_to = 10100;
    bench.enable = 0xFFFF;
    bench.cfg.ramp_delta = ramp;
    bench.cfg.squelch_open += squelch_offset;
    bench.cfg.squelch_close += squelch_offset;
    std::vector<double> seed_error;
    for (int c = 0; c < kChannels; c++) {
      std::vector<std::pair<double, double>> silence(length, {0.0, 0.0});
      std::vector<int64_t> restarts = {0};
      if (c == 5) restarts.push_back(off_to);
      bench.signal[c] = through_matched_filter(silence, level, restarts, c % 2 == 1 || c == 5, rng);

      // Seed against the settled floor, from the model
      ChannelModel model;
      double settled = 0.0;
      int seeded = 0;
      for (int64_t n = 0; n < off_from; n++) {
        model.step(bench.signal[c][n], bench.cfg, false);
        if (n == kWarmUp - 1) seeded = (int)(model.antenna[0].acc >> 16);
        if (n >= off_from / 2) settled += (double)(model.antenna[0].acc >> 16) / (off_from / 2);
      }
      seed_error.push_back((seeded - settled) / 256.0);
    }
    bench.enable_at = [=](int64_t n) -> uint32_t {
      return (n >= off_from && n < off_to) ? 0xFFFF & ~(1u << 5) : 0xFFFF;
    };
    bench.run(length);
    double mean = 0.0;
    double square = 0.0;
    for (double e : seed_error) {
      mean += e / seed_error.size();
      square += e * e / seed_error.size();
    }
    std::printf("false_start: %.0f LSB rms, RAMP_DELTA 0x%X, squelch +0x%X: %zu false burst starts in %lld "
                "channel samples%s\n",
                level, ramp, squelch_offset, bench.got.size(), (long long)(kChannels * length - (off_to - off_from)),
                ramp >= Config().ramp_delta ? "" : " (count not checked below the default)");
    std::printf("false_start: seeded floor minus settled floor %.2f mean, %.2f rms (log2 units)\n", mean,
                std::sqrt(square));
    if (ramp >= Config().ramp_delta && !bench.got.empty())
      fail("false burst start on noise at or above the default threshold");
  } else if (scenario == "detect") {
    // 25 bursts per channel at the given Es/N0, the first right after the
    // warm-up. Every burst must start within its first six symbols, and the
    // noise between the bursts must start none.
    const double es_n0 = 15.0;
    const int symbols = 40;
    const int bursts_per_channel = 25;
    const int64_t length = 24000;
    bench.enable = 0xFFFF;
    bench.cfg.ramp_delta = ramp;
    double amplitude = level * std::pow(10.0, es_n0 / 20.0);
    std::vector<int64_t> centres[kChannels];
    for (int c = 0; c < kChannels; c++) {
      std::vector<std::pair<double, double>> x(length, {0.0, 0.0});
      int64_t start = kWarmUp + 8 - 32 + (int64_t)(rng() % 64);
      for (int b = 0; b < bursts_per_channel; b++) {
        add_d8psk_burst(x, start, symbols, amplitude, rng);
        centres[c].push_back(start + 32);
        start += 4 * symbols + 33 + 300 + (int64_t)(rng() % 400);
      }
      if (start > length) fail("bursts do not fit the run");
      bench.signal[c] = through_matched_filter(x, level, {0}, c % 2 == 1, rng);
    }
    bench.run(length);

    int on_time = 0;
    int late = 0;
    int missed = 0;
    int in_gaps = 0;
    int histogram[12] = {};
    for (int c = 0; c < kChannels; c++) {
      int64_t quiet_from = 0;
      for (int64_t centre : centres[c]) {
        int64_t first = -1;
        for (const Event &e : bench.got) {
          if (e.channel != c) continue;
          if (e.sample >= quiet_from && e.sample < centre - 16) in_gaps++;
          if (first < 0 && e.sample >= centre - 16 && e.sample < centre + 4 * symbols) first = e.sample;
        }
        quiet_from = centre + 4 * symbols + 32;
        if (first < 0) {
          missed++;
          continue;
        }
        int symbol = (int)((first - centre + 16) / 4) - 4;
        histogram[std::clamp(symbol + 1, 0, 11)]++;
        if (first < centre + 24) on_time++;
        else late++;
      }
    }
    int total = kChannels * bursts_per_channel;
    std::printf("detect: %.0f LSB rms, Es/N0 %.0f dB, RAMP_DELTA 0x%X: %d of %d bursts start within six symbols, "
                "%d later, %d missed, %d starts between bursts%s\n",
                level, es_n0, ramp, on_time, total, late, missed, in_gaps,
                ramp == Config().ramp_delta ? "" : " (counts checked only at the default)");
    std::printf("detect: first start by symbol (-1 .. 10):");
    for (int k = 0; k < 12; k++) std::printf(" %d", histogram[k]);
    std::printf("\n");
    if (ramp == Config().ramp_delta) {
      if (on_time * 100 < total * 99) fail("fewer than 99% of the bursts start within six symbols");
      if (in_gaps != 0) fail("burst start on the noise between bursts");
    }
  } else if (scenario == "weak") {
    // Long D8PSK bursts of +level LSB rms per sample (a symbol amplitude of
    // twice that) in noise of the given Es/N0. The floor lies so low that the
    // ramp crosses the threshold before the squelch opens, and the arming rule
    // arms the channel again inside the burst. Per channel c: c % 4 == 0 has
    // no frame sync, 1 opens a frame from symbol 40 to the end of the burst
    // and releases it there, 2 never locks and releases every 64 symbols from
    // symbol 68 on, and 3 is like 1 with a second burst 4 symbols after each
    // frame. Every burst, the second ones included, must start exactly once,
    // within its first six symbols.
    const int symbols = 850;
    const int lock_symbol = 40;
    const int search_symbols = 64;
    const int64_t length = 16500;
    bench.enable = 0xFFFF;
    const double amplitude = 2.0 * level;
    const double noise_rms = amplitude / std::pow(10.0, es_n0 / 20.0);
    struct Burst {
      int64_t start;
      int64_t end;  // one past the last matched filter output with signal
      bool follows;  // 4 symbols after the previous burst
      int release_cycle;
    };
    std::vector<Burst> bursts[kChannels];
    for (int c = 0; c < kChannels; c++) {
      std::vector<std::pair<double, double>> x(length, {0.0, 0.0});
      int64_t start = 600 + (int64_t)(rng() % 200);
      while (true) {
        int count = c % 4 == 3 ? 2 : 1;
        int64_t need = count * 4 * symbols + (count - 1) * 16 + 33;
        if (start + need > length - 200) break;
        for (int k = 0; k < count; k++) {
          add_d8psk_burst(x, start, symbols, amplitude, rng);
          bursts[c].push_back({start, start + 4 * symbols + 64, k > 0, (int)(rng() % 31)});
          start += 4 * symbols + 16;
        }
        start += 300 + (int64_t)(rng() % 400);
      }
      bench.signal[c] = through_matched_filter(x, noise_rms, {0}, c % 2 == 1, rng);
    }
    // Matched filter output at the centre of a symbol
    auto centre = [](const Burst &b, int symbol) { return b.start + 32 + 4 * (int64_t)symbol; };
    // The frame sync drops frame_open in the cycle of the frame's release. The
    // bench changes it with a sample, so a release within 5 cycles of a sample
    // follows the sample that sees the frame closed, and a later one follows
    // the last sample that sees it open.
    bench.frame_open = [&](int c, int64_t n) {
      if (c % 4 != 1 && c % 4 != 3) return false;
      for (const Burst &b : bursts[c]) {
        int64_t end = centre(b, symbols) + (b.release_cycle > 5 ? 1 : 0);
        if (n >= centre(b, lock_symbol) && n < end) return true;
      }
      return false;
    };
    bench.release_gap = [&](int c, int64_t n) {
      for (const Burst &b : bursts[c]) {
        if ((c % 4 == 1 || c % 4 == 3) && n == centre(b, symbols)) return b.release_cycle;
        if (c % 4 == 2) {
          for (int k = 4 + search_symbols; k < symbols; k += search_symbols)
            if (n == centre(b, k)) return (b.release_cycle + k) % 31;
        }
      }
      return -1;
    };

    // Statistics from a model pass: the floor at each ramp, whether the squelch
    // opened, the rises across the threshold inside the bodies of the bursts
    // (where a plain edge would fire again) and the longest calm run there
    int weak = 0;
    int opened = 0;
    int rises = 0;
    int longest_low = 0;
    int64_t total_bursts = 0;
    for (int c = 0; c < kChannels; c++) {
      ChannelModel model;
      bool above_prev = false;
      size_t next = 0;
      int low_run = 0;
      bool open_in_burst = false;
      int floor_at_start = 0;
      for (int64_t n = 0; n < length; n++) {
        model.step(bench.signal[c][n], bench.cfg, false);
        if (next < bursts[c].size()) {
          const Burst &b = bursts[c][next];
          if (n == b.start) {
            floor_at_start = model.last_floor;
            open_in_burst = false;
          }
          if (n >= b.start && n < b.end) {
            open_in_burst = open_in_burst || model.squelch;
            if (n >= centre(b, 6) && n <= centre(b, symbols - 1)) {
              rises += model.last_above && !above_prev;
              low_run = model.last_low ? low_run + 1 : 0;
              longest_low = std::max(longest_low, low_run);
            }
          }
          if (n == b.end - 1) {
            if (!b.follows) weak += floor_at_start + bench.cfg.ramp_delta < bench.cfg.squelch_open;
            opened += open_in_burst;
            total_bursts++;
            low_run = 0;
            next++;
          }
        }
        above_prev = model.last_above;
      }
    }
    int leading = 0;
    for (int c = 0; c < kChannels; c++)
      for (const Burst &b : bursts[c]) leading += !b.follows;
    bench.body = [&](int c, int64_t n) {
      for (const Burst &b : bursts[c])
        if (n >= centre(b, 6) && n <= centre(b, symbols - 1)) return true;
      return false;
    };

    bench.run(length);

    int single = 0;
    int again = 0;
    int missed = 0;
    int in_noise = 0;
    int followers_started = 0;
    for (int c = 0; c < kChannels; c++) {
      in_noise += bench.count_starts(c, 0, bursts[c].front().start);
      for (size_t k = 0; k < bursts[c].size(); k++) {
        const Burst &b = bursts[c][k];
        int64_t until = k + 1 < bursts[c].size() ? bursts[c][k + 1].start : length;
        int at_ramp = bench.count_starts(c, b.start, centre(b, 6));
        int later = bench.count_starts(c, centre(b, 6), until);
        if ((!b.follows && at_ramp != 1) || later != 0) {
          std::printf("  ch %d burst %zu from sample %lld, starts at offsets:", c, k, (long long)b.start);
          for (const Event &e : bench.got)
            if (e.channel == c && e.sample >= b.start - 100 && e.sample < until)
              std::printf(" %lld", (long long)(e.sample - b.start));
          std::printf("\n");
        }
        again += later;
        if (b.follows) {
          followers_started += at_ramp;
        } else if (at_ramp == 1) {
          single++;
        } else {
          missed++;
        }
      }
    }
    std::printf("weak: signal %.0f LSB rms, noise %.1f LSB rms, Es/N0 %.0f dB: %lld bursts (%d after a 4-symbol "
                "gap), %d of %d leading bursts started once by symbol 6, %d missed, %d starts inside a running burst "
                "or its tail, %d at the ramp of a second burst, %d in the noise before the first, %zu burst starts "
                "in all\n",
                level, noise_rms, es_n0, (long long)total_bursts, (int)total_bursts - leading, single, leading, missed,
                again, followers_started, in_noise, bench.got.size());
    std::printf("weak: floor + RAMP_DELTA below SQUELCH_OPEN at %d of %d leading bursts, squelch opened in %d of "
                "%lld, %d rises across the threshold inside the bursts (%d on an armed channel), longest calm run "
                "there %d samples\n",
                weak, leading, opened, (long long)total_bursts, rises, bench.armed_rises, longest_low);
    if (weak != leading) fail("a leading burst did not start from a floor with floor + RAMP_DELTA below SQUELCH_OPEN");
    if (opened != total_bursts) fail("a burst did not open the squelch");
    if (bench.armed_rises == 0) fail("no rise across the threshold on an armed channel inside a burst");
    if (single != leading) fail("a leading burst did not start exactly once at its ramp");
    if (again != 0) fail("a running burst fired again");
    if (followers_started != (int)total_bursts - leading)
      fail("a second burst after the release of a frame did not start exactly once at its ramp");
    if (in_noise != 0) fail("burst start on the noise before the first burst");
  } else if (scenario == "diversity") {
    // Bursts on both antennas with independent noise. By channel c % 8: 0 equal
    // noise, 1 B 20 dB noisier, 2 B dead (enabled, zero), 3 B 36 dB noisier,
    // 4 B enabled at sample 1200 inside an open frame, 5 B alone (A disabled),
    // 6 a strong tone on B from sample 1500 to 3000 with releases, 7 B disabled
    // with noise and bursts on its input.
    const int64_t length = 3800;
    const int64_t b_on = 1200;
    const int64_t tone_from = 1500;
    const int64_t tone_to = 3000;
    const int64_t burst_at[] = {300, 800, 1250, 1700, 2200, 2700, 3200};
    // Quiet noise on A and squelch levels two octaves up keep the noisiest B
    // under the squelch, which it would otherwise hold open
    const double quiet = 3.0;
    bench.enable = 0xFFFF;
    bench.cfg.squelch_open += 0x200;
    bench.cfg.squelch_close += 0x200;
    uint16_t field_a = 0;
    uint16_t field_b = 0;
    uint16_t late_b = 0;
    for (int c = 0; c < kChannels; c++) {
      int kind = c % 8;
      double noise_b = kind == 1 ? quiet * 10.0 : kind == 3 ? quiet * 63.1 : kind == 7 ? noise * 10.0 : quiet;
      auto x_a = shaped_noise(length, quiet, rng);
      auto x_b = kind == 2 ? std::vector<std::pair<double, double>>(length, {0.0, 0.0})
                           : shaped_noise(length, noise_b, rng);
      for (int64_t at : burst_at) {
        int64_t start = at + (int64_t)(rng() % 30);
        int64_t len = 200 + (int64_t)(rng() % 100);
        double amplitude = strong * (1 + rng() % 4);
        add_burst(x_a, start, len, amplitude, rng);
        if (kind != 2) add_burst(x_b, start, len, amplitude, rng);
      }
      if (kind == 6) {
        for (int64_t n = tone_from; n < tone_to; n++) {
          x_b[n].first += 8000.0 * std::cos(0.3 * n);
          x_b[n].second += 8000.0 * std::sin(0.3 * n);
        }
      }
      bench.signal[c] = quantize(x_a);
      bench.signal_b[c] = quantize(x_b);
      if (kind != 5) field_a |= 1u << c;
      if (kind != 7 && kind != 4) field_b |= 1u << c;
      if (kind == 4) late_b |= 1u << c;
    }
    bench.antenna_at = [=](int64_t n) {
      return std::array<uint16_t, kAntennas>{field_a, (uint16_t)(field_b | (n >= b_on ? late_b : 0))};
    };
    bench.frame_open = [=](int c, int64_t n) { return c % 8 == 4 && n >= b_on - 50 && n < b_on + 50; };
    bench.release_gap = [=](int c, int64_t n) {
      return (c % 8 == 6 && n >= tone_from && n < tone_to && n % 200 == 0) ? 9 : -1;
    };
    bench.run(length);

    int fires[8] = {};
    int both[8] = {};
    for (const Event &e : bench.got) {
      int kind = e.channel % 8;
      const lrx::Weights &w = e.weights;
      fires[kind]++;
      both[kind] += w.mask == 3;
      std::string what = "ch " + std::to_string(e.channel) + " sample " + std::to_string(e.sample) + " " +
                         describe(w) + ": ";
      if (kind == 1 && (!(w.mask & 1) || (w.mask == 3 && (w.shifted != 1 || w.shift < 5))))
        fail(what + "B 20 dB noisier must take part only with a shift of at least 5");
      if (kind == 2 && w.mask != 1) fail(what + "a dead antenna B must be left out");
      if (kind == 3 && (w.mask != 1 || w.shifted != 1)) fail(what + "B 36 dB noisier must be capped out");
      if (kind == 4 && e.sample < b_on + kWarmUp && w.mask != 1) fail(what + "B joined before its warm-up");
      if (kind == 5 && w.mask != 2) fail(what + "B alone must be the mask");
      if (kind == 6 && e.sample >= tone_from + kCalmSamples && e.sample < tone_to)
        fail(what + "fired while the tone on B held the channel above its threshold");
      if (kind == 7 && w.mask != 1) fail(what + "a disabled antenna B must be left out");
    }
    int shifts[kWeightCap + 1] = {};
    for (const Event &e : bench.got)
      if (e.channel % 8 == 1 && e.weights.mask == 3) shifts[e.weights.shift]++;
    std::printf("diversity: shifts of B 20 dB noisier (0 .. 7):");
    for (int k = 0; k <= kWeightCap; k++) std::printf(" %d", shifts[k]);
    std::printf("\n");
    int late_both = 0;
    for (const Event &e : bench.got)
      late_both += e.channel % 8 == 4 && e.sample >= b_on + kWarmUp && e.weights.mask == 3;
    std::printf("diversity: %zu burst starts, by kind:", bench.got.size());
    for (int k = 0; k < 8; k++) std::printf(" %d(%d both)", fires[k], both[k]);
    std::printf(", %d model checks\n", bench.model_checks);
    for (int k : {0, 1, 2, 3, 4, 5, 7}) {
      if (fires[k] < 4) fail("kind " + std::to_string(k) + " fired only " + std::to_string(fires[k]) + " times");
    }
    if (both[0] == 0) fail("equal noise never gave both antennas");
    if (late_both == 0) fail("antenna B never joined after its warm-up");
  } else if (scenario == "weights_cap") {
    // Both floors valid and more than WEIGHT_CAP octaves apart: one antenna
    // carries little noise (a dead input's converter noise), the other much
    // more. By channel c % 4: 0 bursts on B alone with B noisier, 1 bursts on A
    // alone with A noisier, 2 bursts on both with B noisier, 3 bursts on both
    // with A noisier. By c / 4 the noise levels, from the specification's
    // example (2 and 32 LSB rms, close to d = 8) to well beyond the cap.
    // The weights of every fire follow from the floors and the ramp flags at
    // the firing sample: beyond the cap a burst on the noisier antenna alone
    // gives it alone (quieter silent at its floor), a burst on both gives the
    // quieter alone, and shifted names the noisier antenna either way.
    const int64_t length = 3400;
    const int64_t burst_at[] = {500, 1050, 1600, 2150, 2700};
    const double quiet_rms[] = {2.0, 2.0, 3.0, 2.0};
    const double noisy_rms[] = {32.0, 64.0, 96.0, 48.0};
    bench.enable = 0xFFFF;
    bench.cfg.squelch_open += 0x400;
    bench.cfg.squelch_close += 0x400;
    bench.antenna_at = [](int64_t) { return std::array<uint16_t, kAntennas>{0xFFFF, 0xFFFF}; };
    std::vector<std::pair<int64_t, int64_t>> bursts[kChannels];
    for (int c = 0; c < kChannels; c++) {
      int kind = c % 4;
      int noisy = kind == 0 || kind == 2 ? 1 : 0;
      bool both = kind >= 2;
      std::vector<std::pair<double, double>> x[kAntennas];
      x[noisy] = shaped_noise(length, noisy_rms[c / 4], rng);
      x[1 - noisy] = shaped_noise(length, quiet_rms[c / 4], rng);
      for (int64_t at : burst_at) {
        int64_t start = at + (int64_t)(rng() % 30);
        int64_t len = 200 + (int64_t)(rng() % 100);
        double amplitude = strong * (1 + rng() % 4);
        add_burst(x[noisy], start, len, amplitude, rng);
        if (both) add_burst(x[1 - noisy], start, len, amplitude, rng);
        bursts[c].push_back({start, start + len});
      }
      bench.signal[c] = quantize(x[0]);
      bench.signal_b[c] = quantize(x[1]);
    }
    bench.run(length);

    int in_case[4] = {};
    int below_cap[4] = {};
    int old_rule_differs = 0;
    for (const Event &e : bench.got) {
      int c = e.channel;
      int kind = c % 4;
      int noisy = kind == 0 || kind == 2 ? 1 : 0;
      int quiet = 1 - noisy;
      bool both = kind >= 2;
      std::string what = "ch " + std::to_string(c) + " sample " + std::to_string(e.sample) + " " +
                         describe(e.weights) + ": ";
      const Fired *f = bench.fired_at(c, e.sample);
      if (f == nullptr) {
        fail(what + "burst start where the reference did not fire");
        continue;
      }
      const LaneFigures *lane = f->lane;
      bool valid_both = lane[0].warm && lane[1].warm && lane[0].floor >= kFloorMin && lane[1].floor >= kFloorMin;
      int d = (std::abs(lane[0].floor - lane[1].floor) + 128) >> 8;
      if (!valid_both) {
        fail(what + "a floor is not valid (" + std::to_string(lane[0].floor) + ", " +
             std::to_string(lane[1].floor) + ")");
        continue;
      }
      int noisier = lane[1].floor >= lane[0].floor ? 1 : 0;
      if (noisier != noisy) {
        fail(what + "the set-up noisy antenna does not have the higher floor");
        continue;
      }
      lrx::Weights expected;
      if (d <= kWeightCap) {
        // Below the cap both stay in, whatever fired
        below_cap[kind]++;
        expected.mask = 3;
        expected.shifted = noisier;
        expected.shift = d;
      } else {
        in_case[kind]++;
        if (!lane[noisy].above && !lane[quiet].above) fail(what + "fired with no ramp above");
        if (!both && lane[quiet].above) fail(what + "the silent quieter antenna's ramp fired");
        if (both && !lane[quiet].above) fail(what + "the quieter antenna's ramp did not fire on a burst on both");
        expected.mask = 1 << (lane[quiet].above ? quiet : noisy);
        expected.shifted = noisier;
        expected.shift = 0;
        // The rule before the review gave the quieter antenna whatever fired
        old_rule_differs += !lane[quiet].above;
      }
      if (!(e.weights == expected)) {
        fail(what + "expected " + describe(expected) + " from floors " + std::to_string(lane[0].floor) + " and " +
             std::to_string(lane[1].floor) + " (d = " + std::to_string(d) + "), ramps A " +
             std::to_string(lane[0].above) + " B " + std::to_string(lane[1].above));
      }
    }
    int started = 0;
    int total = 0;
    for (int c = 0; c < kChannels; c++) {
      for (const auto &b : bursts[c]) {
        total++;
        started += bench.count_starts(c, b.first, b.first + 40) == 1;
      }
    }
    std::printf("weights_cap: %zu burst starts, %d of %d bursts started once in their first 40 samples; beyond the "
                "cap by kind (B alone, A alone, both B noisier, both A noisier): %d %d %d %d, below the cap: %d %d %d "
                "%d; %d fires where the old rule would have kept the silent antenna; %d model checks\n",
                bench.got.size(), started, total, in_case[0], in_case[1], in_case[2], in_case[3], below_cap[0],
                below_cap[1], below_cap[2], below_cap[3], old_rule_differs, bench.model_checks);
    for (int k = 0; k < 4; k++) {
      if (in_case[k] < 10) fail("kind " + std::to_string(k) + " fired beyond the cap only " +
                                std::to_string(in_case[k]) + " times");
    }
    if (started != total) fail("a burst did not start exactly once in its first 40 samples");
  } else if (scenario == "weights_no_floor") {
    // Both antennas warm with floors below FLOOR_MIN that differ by half an
    // octave or more, then a strong tone on both. One antenna is exact zeros
    // (floor 0), the other repeats four samples of which k have a log power
    // of 256 and the rest 0, so its floor is exactly 64 k. Per channel c: the
    // pattern on A for even c and on B for odd c, k = 2 or 3 by c / 2. No
    // floor is valid and both ramps fire on the tone's first sample, so the
    // mask is both antennas, shifted A and shift 0, although the floors are an
    // octave apart after the rounding (the old fire_shift_a demanded shift 1).
    const int64_t length = 600;
    bench.enable = 0xFFFF;
    bench.antenna_at = [](int64_t) { return std::array<uint16_t, kAntennas>{0xFFFF, 0xFFFF}; };
    int64_t onset[kChannels];
    int floor_set[kChannels][kAntennas];
    std::uniform_real_distribution<double> turn(0.05, 0.45);
    for (int c = 0; c < kChannels; c++) {
      int patterned = c % 2;
      int k = 2 + (c / 2) % 2;
      onset[c] = 200 + 13 * (c % 8) + (int64_t)(rng() % 4) + (c >= 8 ? 150 : 0);
      floor_set[c][patterned] = 64 * k;
      floor_set[c][1 - patterned] = 0;
      std::vector<Sample> lanes[kAntennas];
      for (int a = 0; a < kAntennas; a++) lanes[a].assign(length, Sample());
      for (int64_t n = 0; n < onset[c]; n++) lanes[patterned][n] = {0, 1, (n % 4) < k ? 1 : 0};
      std::vector<std::pair<double, double>> tone(length - onset[c]);
      double step = 2.0 * M_PI * turn(rng);
      for (int64_t n = 0; n < (int64_t)tone.size(); n++)
        tone[n] = {strong * std::cos(step * n), strong * std::sin(step * n)};
      std::vector<Sample> quantized = quantize(tone);
      for (int a = 0; a < kAntennas; a++)
        std::copy(quantized.begin(), quantized.end(), lanes[a].begin() + onset[c]);
      bench.signal[c] = lanes[0];
      bench.signal_b[c] = lanes[1];
    }
    bench.run(length);

    int old_rule_rejects = 0;
    for (int c = 0; c < kChannels; c++) {
      std::string where = "ch " + std::to_string(c) + ": ";
      if (bench.count_starts(c, 0, onset[c]) != 0) fail(where + "burst start before the tone");
      if (bench.count_starts(c, onset[c], length) != 1) fail(where + "the tone did not start exactly one burst");
      for (const Event &e : bench.got) {
        if (e.channel != c) continue;
        const Fired *f = bench.fired_at(c, e.sample);
        if (f == nullptr) {
          fail(where + "burst start where the reference did not fire");
          continue;
        }
        // Expected from the floors set up here and the ramp flags of the reference
        LaneFigures lane[kAntennas];
        for (int a = 0; a < kAntennas; a++) {
          if (f->lane[a].floor != floor_set[c][a]) fail(where + "antenna " + std::to_string(a) + " floor " +
                                                        std::to_string(f->lane[a].floor) + ", set up " +
                                                        std::to_string(floor_set[c][a]));
          if (!f->lane[a].warm) fail(where + "antenna " + std::to_string(a) + " not warm at the tone");
          if (!f->lane[a].above) fail(where + "antenna " + std::to_string(a) + "'s ramp did not fire");
          lane[a] = {floor_set[c][a], true, f->lane[a].above};
        }
        lrx::Weights expected;
        expected.mask = (lane[1].above ? 2 : 0) | (lane[0].above ? 1 : 0);
        expected.shifted = 0;
        expected.shift = 0;
        if (!(e.weights == expected))
          fail(where + describe(e.weights) + ", expected " + describe(expected) + " with no valid floor");
        int octaves = (std::abs(lane[0].floor - lane[1].floor) + 128) >> 8;
        old_rule_rejects += expected.mask == 3 && octaves != expected.shift;
      }
    }
    std::printf("weights_no_floor: %zu burst starts on %d channels, %d with both antennas and floors an octave "
                "apart (rejected by the old fire_shift_a), %d model checks\n",
                bench.got.size(), kChannels, old_rule_rejects, bench.model_checks);
    if (old_rule_rejects != kChannels) fail("not every channel gave both antennas with floors an octave apart");
  } else if (scenario == "antenna_enable") {
    // Random ANT_ENABLE fields every 250 samples, open frames on odd channels
    // and random releases, against the bit-true model sample by sample
    const int64_t length = 4000;
    bench.enable = 0xFFFF;
    for (int c = 0; c < kChannels; c++) {
      auto x_a = shaped_noise(length, noise * (1 + c % 3), rng);
      auto x_b = shaped_noise(length, noise * (1 + c % 5), rng);
      int64_t start = 100 + (int64_t)(rng() % 200);
      while (start < length - 50) {
        int64_t len = 20 + (int64_t)(rng() % 400);
        double amplitude = strong * (1 + rng() % 8);
        add_burst(x_a, start, len, amplitude, rng);
        add_burst(x_b, start, len, amplitude / (1 + rng() % 4), rng);
        start += len + 10 + (int64_t)(rng() % 300);
      }
      bench.signal[c] = quantize(x_a);
      bench.signal_b[c] = quantize(x_b);
    }
    std::vector<std::array<uint16_t, kAntennas>> fields;
    for (int64_t k = 0; k * 250 < length; k++) {
      uint16_t a = (uint16_t)(rng() | 0x00FF);
      uint16_t b = (uint16_t)rng();
      fields.push_back({a, b});
    }
    int mid_frame = 0;
    auto open_at = [](int c, int64_t n) { return c % 2 == 1 && n % 500 >= 150 && n % 500 < 400; };
    for (size_t k = 1; k < fields.size(); k++) {
      for (int c = 0; c < kChannels; c++) {
        bool changed = ((fields[k][0] ^ fields[k - 1][0]) | (fields[k][1] ^ fields[k - 1][1])) >> c & 1;
        mid_frame += changed && open_at(c, (int64_t)k * 250);
      }
    }
    bench.antenna_at = [=](int64_t n) { return fields[(size_t)(n / 250)]; };
    bench.frame_open = open_at;
    std::mt19937_64 release_rng(seed);
    bench.release_gap = [&release_rng](int, int64_t) {
      return (release_rng() % 97 == 0) ? (int)(release_rng() % 30) : -1;
    };
    bench.run(length);
    int masks[4] = {};
    for (const Event &e : bench.got) masks[e.weights.mask & 3]++;
    std::printf("antenna_enable: %zu burst starts (mask A %d, B %d, both %d), %d enable changes in open frames, "
                "%d model checks\n",
                bench.got.size(), masks[1], masks[2], masks[3], mid_frame, bench.model_checks);
    if (bench.got.size() < 20) fail("too few burst starts to be a test");
    if (masks[1] == 0 || masks[2] == 0 || masks[3] == 0) fail("not every mask was seen");
    if (mid_frame == 0) fail("no antenna enable changed inside an open frame");
  } else if (scenario == "enable_at_start") {
    // Antenna B disabled and enabled again at cycle offsets around the burst
    // starts of every channel, with A enabled throughout. Both antennas carry
    // each burst, B two samples later and with twice A's noise, so A's ramp
    // fires first and the firing sample does not depend on B. Per channel: B disabled at a burst
    // (D), enabled at the next one (E), then a burst after B's warm-up (C),
    // twice over. The offsets run from 8 cycles before the firing sample's
    // i_valid to 23 after it, one channel each.
    const int64_t length = 1400;
    const int64_t burst_from[] = {250, 430, 700, 900, 1080, 1320};
    const unsigned both = 3;
    const unsigned a_only = 1;
    bench.enable = 0xFFFF;
    bench.cfg.squelch_open += 0x400;
    bench.cfg.squelch_close += 0x400;
    bench.antenna_at = [](int64_t) { return std::array<uint16_t, kAntennas>{0xFFFF, 0xFFFF}; };
    struct Plan {
      int burst;  // index into burst_from
      int offset;
      unsigned before;
      unsigned after;
      int64_t sample = -1;
    };
    std::vector<Plan> plans[kChannels];
    for (int c = 0; c < kChannels; c++) {
      auto x_a = shaped_noise(length, noise, rng);
      auto x_b = shaped_noise(length, 2 * noise, rng);
      for (int64_t at : burst_from) {
        int64_t start = at + (int64_t)(rng() % 20);
        double amplitude = strong * 2;
        std::mt19937_64 copy = rng;
        add_burst(x_a, start, 40, amplitude, rng);
        add_burst(x_b, start + 2, 40, amplitude, copy);
      }
      bench.signal[c] = quantize(x_a);
      bench.signal_b[c] = quantize(x_b);
      plans[c] = {{0, -8 + c, both, a_only}, {1, 7 - c, a_only, both},
                  {3, 8 + c, both, a_only}, {4, 23 - c, a_only, both}};
    }

    // The enables a sample sees when its channel switches at this offset:
    // the AND over its i_valid cycle to its evaluation cycle
    auto seen = [](unsigned before, unsigned after, int offset) {
      if (offset <= 0) return after;
      if (offset > kEvalDelay) return before;
      return before & after;
    };

    // Firing samples from the reference, run with the enables the switches
    // give. A burst fires where the reference fires with the enables before
    // the switch, and it must fire there with those the sample sees too.
    for (int c = 0; c < kChannels; c++) {
      ChannelModel model;
      unsigned enabled = both;
      int64_t n = 0;
      for (Plan &plan : plans[c]) {
        for (; n < length && plan.sample < 0; n++) {
          Sample lanes[kAntennas] = {bench.signal[c][n], bench.signal_b[c][n]};
          lrx::Weights weights;
          ChannelModel trial = model;
          if (trial.step(lanes, bench.cfg, enabled, false, false, weights) && n >= burst_from[plan.burst]) {
            std::string where = "ch " + std::to_string(c) + " sample " + std::to_string(n) + ": ";
            unsigned at_fire = seen(plan.before, plan.after, plan.offset);
            trial = model;
            if (!trial.step(lanes, bench.cfg, at_fire, false, false, weights) || !trial.last_lane[0].above)
              fail(where + "antenna A's ramp does not fire");
            plan.sample = n;
            enabled = plan.after;
          }
          model = trial;
        }
        if (plan.sample < 0) fail("ch " + std::to_string(c) + ": the reference fires on no burst " +
                                  std::to_string(plan.burst));
        bench.switches.push_back({c, plan.sample, plan.offset, plan.after});
      }
    }
    bench.run(length);

    // Each switched burst against the rule, and the burst after it
    int seen_by_offset[2][40] = {};
    int switched = 0;
    for (int c = 0; c < kChannels; c++) {
      for (const Plan &plan : plans[c]) {
        bool disable = plan.after == a_only;
        std::string where = "ch " + std::to_string(c) + (disable ? " B disabled" : " B enabled") + " at offset " +
                            std::to_string(plan.offset) + " of sample " + std::to_string(plan.sample) + ": ";
        const Event *start = nullptr;
        const Event *following = nullptr;
        for (const Event &e : bench.got) {
          if (e.channel != c) continue;
          if (e.sample == plan.sample) start = &e;
          if (e.sample > plan.sample && (following == nullptr || e.sample < following->sample)) following = &e;
        }
        const Fired *fired = bench.fired_at(c, plan.sample);
        if (start == nullptr || fired == nullptr) {
          fail(where + "no burst start on the firing sample");
          continue;
        }
        switched++;

        // The decision sees a disable up to the evaluation cycle. A newly
        // enabled B is never warm, so A stays alone whatever the offset.
        lrx::Weights expected;
        if (disable && plan.offset > kEvalDelay) {
          expected = spec_weights(fired->lane);
          if (expected.mask != 3) fail(where + "the floors leave B out, " + describe(expected));
        }
        if (!disable && fired->lane[1].warm) fail(where + "B is warm in the reference");
        if (!(start->weights == expected))
          fail(where + describe(start->weights) + ", expected " + describe(expected));
        seen_by_offset[disable ? 0 : 1][plan.offset + 8] = start->weights.mask;

        // The next burst has the new enables, and B is warm again by then
        if (following == nullptr) {
          fail(where + "no burst start after it");
          continue;
        }
        const Fired *next = bench.fired_at(c, following->sample);
        lrx::Weights later;
        if (!disable && next != nullptr) {
          if (!next->lane[1].warm) fail(where + "B not warm at the next burst");
          later = spec_weights(next->lane);
          if (later.mask != 3) fail(where + "the floors leave B out of the next burst, " + describe(later));
        }
        if (!(following->weights == later))
          fail(where + "next burst " + describe(following->weights) + ", expected " + describe(later));
      }
    }
    std::printf("enable_at_start: %d switched burst starts, %zu burst starts in all, %d model checks\n", switched,
                bench.got.size(), bench.model_checks);
    for (int d = 0; d < 2; d++) {
      std::printf("enable_at_start: mask with B %s at offsets -8 .. 23:", d == 0 ? "disabled" : "enabled");
      for (int k = 0; k < 32; k++) std::printf(" %d", seen_by_offset[d][k]);
      std::printf("\n");
    }
    if (switched != 4 * kChannels) fail("not every switch met its burst start");
  } else if (scenario == "silent_warmup") {
    // Exact zeros on both lanes through the warm-up and well past it, then a
    // strong tone that starts abruptly. The floors stay at 0, below the floor
    // minimum, so the weights come from the ramps alone. By channel c % 4: A
    // alone with the tone on A, both antennas with the tone on both, both
    // antennas with the tone on A only, and B alone with the tone on B.
    // Channels 8 to 15 stay silent for longer.
    const int64_t length = 700;
    bench.enable = 0xFFFF;
    uint16_t field_a = 0;
    uint16_t field_b = 0;
    int64_t onset[kChannels];
    unsigned carried[kChannels];
    std::uniform_real_distribution<double> turn(0.05, 0.45);
    for (int c = 0; c < kChannels; c++) {
      int kind = c % 4;
      onset[c] = (c < 8 ? kWarmUp + 2 : 400) + 7 * (c % 8) + (int64_t)(rng() % 4);
      carried[c] = kind == 0 || kind == 2 ? 1u : kind == 1 ? 3u : 2u;
      if (kind != 3) field_a |= 1u << c;
      if (kind != 0) field_b |= 1u << c;
      std::vector<std::pair<double, double>> x_a(length, {0.0, 0.0});
      std::vector<std::pair<double, double>> x_b(length, {0.0, 0.0});
      double step = 2.0 * M_PI * turn(rng);
      for (int64_t n = onset[c]; n < length; n++) {
        double re = strong * std::cos(step * n);
        double im = strong * std::sin(step * n);
        if (carried[c] & 1) x_a[n] = {re, im};
        if (carried[c] & 2) x_b[n] = {re, im};
      }
      bench.signal[c] = quantize(x_a);
      bench.signal_b[c] = quantize(x_b);
    }
    bench.antenna_at = [=](int64_t) { return std::array<uint16_t, kAntennas>{field_a, field_b}; };
    bench.run(length);

    for (int c = 0; c < kChannels; c++) {
      std::string where = "ch " + std::to_string(c) + ": ";
      if (bench.count_starts(c, 0, onset[c]) != 0) fail(where + "burst start on the silence");
      if (bench.count_starts(c, onset[c], length) != 1) fail(where + "the tone did not start exactly one burst");
      for (const Event &e : bench.got) {
        if (e.channel != c) continue;
        if (e.sample >= onset[c] + 4) fail(where + "burst start later than the tone's fourth sample");
        if (e.weights.mask != (int)carried[c] || e.weights.shifted != 0 || e.weights.shift != 0)
          fail(where + describe(e.weights) + ", expected the antennas carrying the tone, unshifted");
      }
    }
    std::printf("silent_warmup: %zu burst starts on %d channels, %d model checks\n", bench.got.size(), kChannels,
                bench.model_checks);
  } else if (scenario == "lock_race") {
    // A ramp per channel that meets a frame sync about to lock, then a fade
    // longer than the bridge time and a second burst inside the frame. By
    // channel c % 4 at the first burst: 0 the frame opens on the ramp's
    // firing sample, 1 header_due is high there for a few samples and the
    // frame opens after them, 2 header_due falls again without a lock, and 3
    // the same on both antennas with B 24 times noisier and its burst six
    // samples ahead, with header_due held until A's ramp rises too. The
    // firing sample of each ramp comes from the reference ahead of the run.
    const int64_t length = 1800;
    const int64_t first_from = 300;
    const int64_t never = length + 1;
    bench.enable = 0xFFFF;
    bench.cfg.bridge_time = 120;
    bench.cfg.squelch_open += 0x400;
    bench.cfg.squelch_close += 0x400;
    uint16_t field_b = 0;
    struct Plan {
      int kind;
      int lead;  // samples of header_due before the ramp
      int wait;  // samples of header_due from the ramp on
      int64_t burst = 0;
      int64_t ramp = -1;  // fires here with no frame and no header due
      int64_t due_from = never;
      int64_t due_to = never;
      int64_t open_from = never;
    };
    std::vector<Plan> plans;
    for (int c = 0; c < kChannels; c++) {
      const int kind = c % 4;
      const int lead[] = {0, 1, 3, 2};
      const int wait[] = {1, 2, 4, 3};
      Plan plan{kind, lead[c / 4], wait[(c / 4 + kind) % 4]};
      plan.burst = first_from + (int64_t)(rng() % 60);
      int64_t fade = 250 + (int64_t)(rng() % 50);
      int64_t second = plan.burst + 500 + fade;
      std::vector<std::pair<double, double>> x_a = shaped_noise(length, kind == 3 ? 2.0 : noise, rng);
      std::vector<std::pair<double, double>> x_b(length, {0.0, 0.0});
      if (kind == 3) {
        field_b |= 1u << c;
        x_b = shaped_noise(length, 48.0, rng);
        add_burst(x_b, plan.burst - 6, 506, strong * 4, rng);
        add_burst(x_b, second, 400, strong * 4, rng);
      }
      add_burst(x_a, plan.burst, 500, strong * 4, rng);
      add_burst(x_a, second, 400, strong * 4, rng);
      bench.signal[c] = quantize(x_a);
      bench.signal_b[c] = quantize(x_b);
      plans.push_back(plan);
    }
    bench.antenna_at = [=](int64_t) { return std::array<uint16_t, kAntennas>{0xFFFF, field_b}; };
    bench.frame_open = [&plans](int c, int64_t n) { return n >= plans[c].open_from; };
    bench.header_due = [&plans](int c, int64_t n) { return n >= plans[c].due_from && n < plans[c].due_to; };

    // Plans from the reference: the first sample that would fire with no
    // frame and no header due, and for kind 3 the first sample after it on
    // which A is above too
    for (int c = 0; c < kChannels; c++) {
      Plan &plan = plans[c];
      unsigned enabled = plan.kind == 3 ? 3u : 1u;
      ChannelModel model;
      for (int64_t n = 0; n < length; n++) {
        Sample lanes[kAntennas] = {bench.signal[c][n], bench.signal_b[c][n]};
        lrx::Weights weights;
        if (plan.ramp < 0 && n >= plan.burst - 8) {
          ChannelModel trial = model;
          if (trial.step(lanes, bench.cfg, enabled, false, false, weights)) {
            plan.ramp = n;
            int wait = plan.wait;
            if (plan.kind == 3) {
              ChannelModel ahead = model;
              for (wait = 0; n + wait < length; wait++) {
                Sample later[kAntennas] = {bench.signal[c][n + wait], bench.signal_b[c][n + wait]};
                ahead.step(later, bench.cfg, enabled, false, true, weights);
                if (ahead.last_lane[0].above) break;
              }
              plan.wait = wait;
            }
            if (plan.kind == 0) {
              plan.open_from = n;
            } else {
              plan.due_from = n - plan.lead;
              plan.due_to = n + plan.wait;
              plan.open_from = plan.kind == 1 ? plan.due_to : plan.due_to + 20;
            }
          }
        }
        model.step(lanes, bench.cfg, enabled, bench.frame_open(c, n), bench.header_due(c, n), weights);
      }
      if (plan.ramp < 0) fail("ch " + std::to_string(c) + ": the reference fires on no ramp");
    }

    // Each case counted from the reference's view of every sample
    int rise_at_open = 0;
    int wait_then_lock = 0;
    int wait_then_fire = 0;
    int moved_weights = 0;
    int bridged_fire = 0;
    int waits = 0;
    bool was_waiting[kChannels] = {};
    bool was_open[kChannels] = {};
    lrx::Weights weights_at_wait[kChannels];
    bench.observe = [&](int c, int64_t, const ChannelModel &m, bool fire, bool open, bool due) {
      waits += m.last_wait;
      if (m.last_wait && !was_waiting[c]) weights_at_wait[c] = spec_weights(m.last_lane);
      if (open && !was_open[c] && m.last_rise_at_open && !was_waiting[c] && !fire) rise_at_open++;
      if (open && !was_open[c] && was_waiting[c] && !fire) wait_then_lock++;
      if (fire && was_waiting[c] && !due && !open) {
        wait_then_fire++;
        if (!(spec_weights(m.last_lane) == weights_at_wait[c])) moved_weights++;
      }
      if (fire && open) bridged_fire++;
      was_waiting[c] = m.last_wait;
      was_open[c] = open;
    };
    bench.run(length);

    // One start per burst: the late fire of kinds 2 and 3 exactly when
    // header_due falls, the second burst inside the frame on every channel
    for (int c = 0; c < kChannels; c++) {
      const Plan &plan = plans[c];
      std::string where = "ch " + std::to_string(c) + " ramp at sample " + std::to_string(plan.ramp) + ": ";
      int at_first = bench.count_starts(c, plan.burst - 8, plan.burst + 500);
      int at_second = bench.count_starts(c, plan.burst + 500, length);
      int late = bench.count_starts(c, plan.due_to, plan.due_to + 1);
      if (plan.kind <= 1 && at_first != 0) fail(where + "a burst start closed the frame that opened on the ramp");
      if (plan.kind >= 2 && (at_first != 1 || late != 1)) fail(where + "no single start as header_due fell");
      if (at_second != 1) fail(where + "the burst after the fade did not start exactly once");
    }
    std::printf("lock_race: %zu burst starts, %d rises on a frame's first sample, %d waits, %d waits ended by a "
                "lock and %d by a late fire (%d with weights other than at the wait), %d bridged fires in a frame, "
                "%d model checks\n",
                bench.got.size(), rise_at_open, waits, wait_then_lock, wait_then_fire, moved_weights, bridged_fire,
                bench.model_checks);
    if (rise_at_open == 0) fail("no arming from outside a frame met a ramp on the frame's first sample");
    if (wait_then_lock == 0) fail("no ramp waited for a header that then locked");
    if (wait_then_fire == 0) fail("no ramp fired late after header_due fell");
    if (moved_weights == 0) fail("no late fire had weights other than those of its first waiting sample");
    if (bridged_fire == 0) fail("no bridged fire inside a frame");
  } else if (scenario == "noise_both") {
    // Independent noise on both antennas of every channel at the default thresholds
    int64_t length = 6000;
    bench.enable = 0xFFFF;
    bench.antenna_at = [](int64_t) { return std::array<uint16_t, kAntennas>{0xFFFF, 0xFFFF}; };
    for (int c = 0; c < kChannels; c++) {
      bench.signal[c] = quantize(shaped_noise(length, noise * (1 + c % 4), rng));
      bench.signal_b[c] = quantize(shaped_noise(length, noise * (1 + (c / 4) % 4), rng));
    }
    bench.run(length);
    std::printf("noise_both: %zu burst starts in %d channel samples on two antennas\n", bench.got.size(),
                16 * 6000);
    if (!bench.got.empty()) fail("false burst start on noise");
  } else {
    fail("unknown scenario " + scenario);
  }
  bench.finish();
  return 0;
}
