// Timing unit testbench: shaped D8PSK bursts on two antennas in, every symbol
// checked against the bit-true model and against a reference written from the
// timing unit's design section.
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

#include "Vlrx_timing.h"
#include "lrx_model.h"

namespace {

constexpr int kChannels = 16;
constexpr int kAntennas = 2;
constexpr int kPowerFraction = 4;
constexpr int kPowerAverageShift = 2;
constexpr int kSpacing = 40;
constexpr int kPre = 16;
constexpr int kAcq = 96;
constexpr int kLatencyBound = 25;
constexpr int kLatencyBoundLargeStep = 53;  // estimate step of a quarter symbol or more
constexpr int kTimingTolerance = 8;  // CORDIC against atan2 of the exact sums
constexpr int kReadyLag = 4;
constexpr int kReplayWait = 8;
constexpr int kSquelchDelay = 6;  // cycles from a sample to the burst detector's squelch update
constexpr double kRolloff = 0.6;
constexpr uint64_t kWatchdog = 20000000;

int failures = 0;

void fail(const std::string &msg) {
  if (failures < 20) std::printf("FAIL: %s\n", msg.c_str());
  failures++;
}

int64_t floor_shift(int64_t v, int s) { return v >> s; }  // arithmetic on this target

struct Sample {
  int exponent = 0;
  int i = 0;
  int q = 0;
};

// Raised cosine pulse, t in symbols
double raised_cosine(double t) {
  if (std::fabs(t) < 1e-9) return 1.0;
  double denom = 1.0 - 4.0 * kRolloff * kRolloff * t * t;
  double sinc = std::sin(M_PI * t) / (M_PI * t);
  if (std::fabs(denom) < 1e-9) return M_PI / 4.0 * sinc;
  return sinc * std::cos(M_PI * kRolloff * t) / denom;
}

struct Burst {
  int64_t start;     // sample index of symbol 0 (before the timing offset)
  double tau;        // timing offset in symbols, [0, 1)
  double amplitude;  // peak symbol amplitude in LSB on antenna A
  int symbols;
  double drift = 0.0;  // symbol period is 4 * (1 + drift) samples
  double amplitude_b = 0.0;  // on antenna B
  double tau_b = 0.0;        // extra timing offset on antenna B, in symbols
};

// One channel's matched filter output on both antennas, built from its bursts
// and independent noise
struct ChannelSignal {
  std::vector<Sample> samples[kAntennas];

  void build(int64_t length, const std::vector<Burst> &bursts, const double noise[kAntennas],
             std::mt19937_64 &rng) {
    std::vector<double> re[kAntennas], im[kAntennas];
    for (int a = 0; a < kAntennas; a++) {
      re[a].assign(length, 0.0);
      im[a].assign(length, 0.0);
      if (noise[a] <= 0.0) continue;
      std::normal_distribution<double> gauss(0.0, noise[a]);
      for (int64_t n = 0; n < length; n++) {
        re[a][n] = gauss(rng);
        im[a][n] = gauss(rng);
      }
    }
    std::uniform_int_distribution<int> step(0, 7);
    std::uniform_real_distribution<double> turn(0.0, 2.0 * M_PI);
    for (const Burst &burst : bursts) {
      double phase = 0.0;
      double carrier_b = turn(rng);
      for (int k = 0; k < burst.symbols; k++) {
        phase += step(rng) * M_PI / 4.0;
        double ramp = k < 4 ? (k + 1) / 5.0 : 1.0;
        for (int a = 0; a < kAntennas; a++) {
          double amplitude = a == 0 ? burst.amplitude : burst.amplitude_b;
          if (amplitude <= 0.0) continue;
          double tau = a == 0 ? burst.tau : burst.tau + burst.tau_b;
          double theta = a == 0 ? phase : phase + carrier_b;
          add_symbol(re[a], im[a], burst, k, tau, amplitude * ramp, theta);
        }
      }
    }
    for (int a = 0; a < kAntennas; a++) quantize(re[a], im[a], samples[a]);
  }

 private:
  static void add_symbol(std::vector<double> &re, std::vector<double> &im, const Burst &burst,
                         int k, double tau, double a, double phase) {
    int64_t length = (int64_t)re.size();
    double centre = burst.start + 4.0 * (k * (1.0 + burst.drift) + tau);
    int64_t lo = std::max<int64_t>(0, (int64_t)std::floor(centre - 24));
    int64_t hi = std::min<int64_t>(length - 1, (int64_t)std::ceil(centre + 24));
    for (int64_t n = lo; n <= hi; n++) {
      double g = raised_cosine((n - centre) / 4.0);
      re[n] += a * g * std::cos(phase);
      im[n] += a * g * std::sin(phase);
    }
  }

  // Block exponent over 16 samples
  static void quantize(const std::vector<double> &re, const std::vector<double> &im,
                       std::vector<Sample> &samples) {
    int64_t length = (int64_t)re.size();
    samples.assign(length, Sample());
    for (int64_t block = 0; block < length; block += 16) {
      double peak = 0.0;
      for (int64_t n = block; n < std::min<int64_t>(length, block + 16); n++)
        peak = std::max({peak, std::fabs(re[n]), std::fabs(im[n])});
      int e = 0;
      while (e < 7 && peak / std::ldexp(1.0, e) >= 32767.0) e++;
      for (int64_t n = block; n < std::min<int64_t>(length, block + 16); n++) {
        auto quant = [&](double v) {
          double m = std::nearbyint(v / std::ldexp(1.0, e));
          return (int)std::clamp(m, -32768.0, 32767.0);
        };
        samples[n].exponent = e;
        samples[n].i = quant(re[n]);
        samples[n].q = quant(im[n]);
      }
    }
  }
};

// Reference arithmetic from the design section
uint64_t term_of(const Sample &s) {
  uint64_t power = (uint64_t)((int64_t)s.i * s.i + (int64_t)s.q * s.q);
  return (power << (2 * s.exponent)) >> 4;
}

struct Sums {
  int64_t re = 0;
  int64_t im = 0;
};

struct Weights {
  int mask = 1;
  int shifted = 0;
  int shift = 0;
  int bits() const { return (mask << 4) | (shifted << 3) | shift; }
  // Right shift of antenna a, or -1 when it takes no part
  int shift_of(int a) const {
    if (!(mask >> a & 1)) return -1;
    return a == shifted ? shift : 0;
  }
};

Sums window_sums(const std::vector<Sample> &samples, int64_t first, int64_t last) {
  Sums sums;
  for (int64_t n = first; n <= last; n++) {
    int64_t t = (int64_t)term_of(samples[n]);
    switch (n & 3) {
      case 0: sums.re += t; break;
      case 1: sums.im -= t; break;
      case 2: sums.re -= t; break;
      default: sums.im += t; break;
    }
  }
  return sums;
}

// Each antenna's exact window, combined with the burst's weights
Sums combined_sums(const ChannelSignal &signal, const Weights &weights, int64_t first,
                   int64_t last) {
  Sums combined;
  for (int a = 0; a < kAntennas; a++) {
    int shift = weights.shift_of(a);
    if (shift < 0) continue;
    Sums sums = window_sums(signal.samples[a], first, last);
    combined.re += floor_shift(sums.re, shift);
    combined.im += floor_shift(sums.im, shift);
  }
  return combined;
}

int timing_from_sums(const Sums &sums) {
  double angle = std::atan2((double)sums.im, (double)sums.re) / (2.0 * M_PI) * 65536.0;
  long t = std::lround(-angle);
  return (int)(((t % 65536) + 65536) % 65536);
}

int sliding_timing(const ChannelSignal &signal, const Weights &weights, int64_t p0, int64_t r) {
  return timing_from_sums(combined_sums(signal, weights, std::max(p0 + 1, r - 127), r));
}

int signed_step(int from, int to) {
  int d = (to - from) & 0xFFFF;
  return d >= 32768 ? d - 65536 : d;
}

int circular_distance(int a, int b) {
  int d = ((a - b) % 65536 + 65536) % 65536;
  return std::min(d, 65536 - d);
}

struct Lane {
  int exponent = 0;
  int i = 0;
  int q = 0;
};

struct Symbol {
  int channel = 0;
  int burst_start = 0;
  int period = 0;
  Lane lane[kAntennas];
  int timing = 0;
  int power[kAntennas] = {};
  int weights = 0;
  int slip = 0;
  int ready = 0;
  int replay = 0;
  int squelch = 0;
};

// The canceller fields of the model's symbols, compared once the model has them
template <typename T, typename = void>
struct HasCancelFields : std::false_type {};
template <typename T>
struct HasCancelFields<T, std::void_t<decltype(std::declval<T>().slip),
                                      decltype(std::declval<T>().squelch)>> : std::true_type {};

// Whether the model's canceller fields match; false with an empty message when it has none
template <typename ModelSymbol>
bool same_cancel_fields(const Symbol &got, const ModelSymbol &want, char *msg, size_t size) {
  msg[0] = 0;
  if constexpr (HasCancelFields<ModelSymbol>::value) {
    if (got.slip == want.slip && got.ready == want.ready && got.replay == (int)want.replay &&
        got.squelch == (int)want.squelch)
      return true;
    std::snprintf(msg, size,
                  "ch %d period %d model: got slip %d ready %d replay %d squelch %d, model slip %d "
                  "ready %d replay %d squelch %d",
                  got.channel, got.period, got.slip, got.ready, got.replay, got.squelch, want.slip,
                  want.ready, (int)want.replay, (int)want.squelch);
  }
  return false;
}

template <typename Model>
void push_with_squelch(Model &model, const lrx::MfSample &sample, std::vector<lrx::Symbol> &out,
                       bool squelch) {
  if constexpr (HasCancelFields<typename std::decay_t<decltype(out)>::value_type>::value) {
    model.push(sample, out, squelch);
  } else {
    (void)squelch;
    model.push(sample, out);
  }
}

Lane interpolate(const std::vector<Sample> &samples, int64_t base, int timing) {
  int64_t m = (int64_t)(timing & 0x3FFF) << 2;
  int64_t a = floor_shift(m * (m - 65536), 16);
  int64_t a6 = floor_shift(a * 21845, 17);
  int64_t b2 = floor_shift(a, 1) - 65536;
  int64_t h[4];
  h[0] = -floor_shift(a6 * (m - 131072), 16);
  h[1] = floor_shift(b2 * (m - 65536), 16);
  h[2] = -floor_shift(b2 * m, 16);
  h[3] = floor_shift(a6 * (m + 65536), 16);
  int emax = 0;
  for (int k = 0; k < 4; k++) emax = std::max(emax, samples[base - 1 + k].exponent);
  int64_t si = 0, sq = 0;
  for (int k = 0; k < 4; k++) {
    const Sample &s = samples[base - 1 + k];
    int shift = emax - s.exponent;
    si += floor_shift(s.i, shift) * h[k];
    sq += floor_shift(s.q, shift) * h[k];
  }
  auto fits = [](int64_t v) { return v >= -32768 && v <= 32767; };
  auto sat = [](int64_t v) { return (int)std::clamp<int64_t>(v, -32768, 32767); };
  int64_t yi1 = floor_shift(si + (1 << 15), 16), yq1 = floor_shift(sq + (1 << 15), 16);
  int64_t yi2 = floor_shift(si + (1 << 16), 17), yq2 = floor_shift(sq + (1 << 16), 17);
  Lane out;
  if (fits(yi1) && fits(yq1)) {
    out.i = (int)yi1;
    out.q = (int)yq1;
    out.exponent = emax;
  } else if (emax < 7) {
    if (!fits(yi2) || !fits(yq2)) fail("reference: half-scale result does not fit");
    out.i = sat(yi2);
    out.q = sat(yq2);
    out.exponent = emax + 1;
  } else {
    out.i = sat(yi1);
    out.q = sat(yq1);
    out.exponent = 7;
  }
  return out;
}

// Log power of the burst detector, 256 per octave
int log_power_of(const Lane &lane) {
  uint64_t power = (uint64_t)((int64_t)lane.i * lane.i + (int64_t)lane.q * lane.q);
  if (power == 0) return 0;
  int lead = 63 - __builtin_clzll(power);
  int fraction = (int)(((power << 8) >> lead) & 255);
  return 256 * lead + 512 * lane.exponent + fraction;
}

int next_average(int average, int p, bool first) {
  if (first) return p << kPowerFraction;
  return average + (int)floor_shift((int64_t)(p << kPowerFraction) - average, kPowerAverageShift);
}

// One burst start as the checker sees it
struct Expected {
  int64_t p0;           // firing sample (absolute index)
  Weights weights;
  int64_t limit;        // last support sample allowed (next start), -1 for open end
  bool acquires = true; // 96 samples follow before the next start
  bool truncated = false;
  bool seen = false;
  int epoch = 0;
  int timing = -1;      // from the first symbol, checked against the model
  int64_t base0 = 0;
  int64_t next = 0;     // symbols received
  int64_t last_base = 0;
  int last_timing = 0;
  int average[kAntennas] = {};
  int slip = 0;         // 8-bit two's complement net slip of the symbols so far
  double tau = -1.0;    // true timing of the burst it should lock to, -1 when unknown
};

struct ChannelCheck {
  std::vector<Expected> bursts;
  size_t current = 0;  // index of the burst whose stream is running
  bool any = false;
};

class Bench {
 public:
  Bench(uint64_t seed) : rng_(seed), squelch_rng_(seed * 104729 + 3) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    top_ = std::make_unique<Vlrx_timing>(context_.get());
  }

  // Scenario setup
  std::vector<ChannelSignal> signal{kChannels};
  std::vector<ChannelCheck> check{kChannels};
  uint32_t enable = 0;
  double ready_low_probability = 0.0;
  int ready_low_run_max = 0;
  std::vector<uint64_t> sample_cycle[kChannels];
  std::map<int, int> latency_max;  // by last support sample mod 4
  int latency_checked = 0;
  int slips = 0;
  int starts_during_replay = 0;
  int large_steps = 0;
  int latency_skip_after = 8;  // samples after the acquisition end before checking
  int64_t stall_at_sample = -1;
  int stall_cycles = 0;
  int stall_channel = 0;
  int model_checked = 0;
  int model_cancel_checked = 0;
  int cancel_checked = 0;
  int replays_checked = 0;
  int slipped_symbols = 0;
  int squelch_open_symbols = 0;
  int powers_checked[kAntennas] = {};

  struct Event {
    int channel;
    int64_t p0;
    int delay;
    double tau;
    Weights weights;
  };
  std::vector<Event> events;   // sorted by p0 per channel order of use
  std::vector<int64_t> resets; // reset before the sample of this period index (all channels)

  void reset_dut(int cycles) {
    top_->i_rst_n = 0;
    top_->i_valid = 0;
    top_->i_burst_start_valid = 0;
    top_->i_ready = 1;
    top_->i_squelch_open = squelch_;
    for (int c = 0; c < cycles; c++) tick();
    top_->i_rst_n = 1;
  }

  void tick() {
    top_->i_clk = 0;
    top_->eval();
    // Output transfer in this cycle
    if (top_->i_rst_n && top_->o_valid) {
      if (!head_seen_) {
        head_seen_ = true;
        head_cycle_ = cycle_;
      }
      if (top_->i_ready) {
        take_symbol();
        head_seen_ = false;
      }
    } else {
      head_seen_ = false;
    }
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    if (cycle_ > kWatchdog) {
      fail("watchdog");
      finish();
    }
  }

  void drive_ready() {
    if (stall_left_ > 0) {
      stall_left_--;
      top_->i_ready = 0;
      stalled_since_ = cycle_;
      return;
    }
    if (low_left_ > 0) {
      low_left_--;
      top_->i_ready = 0;
      stalled_since_ = cycle_;
      return;
    }
    std::uniform_real_distribution<double> u(0.0, 1.0);
    if (ready_low_probability > 0 && u(rng_) < ready_low_probability / 8.0) {
      low_left_ = std::uniform_int_distribution<int>(1, ready_low_run_max)(rng_);
      top_->i_ready = 0;
      stalled_since_ = cycle_;
      return;
    }
    top_->i_ready = 1;
  }

  // Runs the samples 0..length-1 of every enabled channel, period by period
  void run(int64_t length) {
    reset_dut(3);
    std::uniform_int_distribution<int> extra(0, 8);
    std::vector<std::deque<Event>> pending(kChannels);
    for (const Event &e : events) pending[e.channel].push_back(e);
    for (int c = 0; c < kChannels; c++) {
      sample_cycle[c].assign(length, 0);
      stored_squelch_[c].assign(length, 0);
      std::sort(pending[c].begin(), pending[c].end(),
                [](const Event &a, const Event &b) { return a.p0 < b.p0; });
    }
    size_t reset_index = 0;
    for (int64_t n = 0; n < length; n++) {
      if (reset_index < resets.size() && resets[reset_index] == n) {
        reset_index++;
        apply_reset();
        // An input sample in the first cycle after reset
        first_after_reset_ = true;
      }
      for (int c = 0; c < kChannels; c++) {
        if (!(enable >> c & 1)) continue;
        top_->i_enable = enable;
        drive_ready();
        top_->i_valid = 1;
        drive_sample(c, n);
        // The sample is stored with the squelch as the channel's previous sample left it
        stored_squelch_[c][n] = squelch_ >> c & 1;
        top_->i_squelch_open = squelch_;
        model_push(c, n);
        sample_cycle[c][n] = cycle_;
        newest_[c] = n;
        if (stall_at_sample == n && c == stall_channel) stall_left_ = stall_cycles;
        tick();
        top_->i_valid = 0;
        int gap = first_after_reset_ ? kSpacing - 1 : kSpacing - 1 + extra(rng_);
        first_after_reset_ = false;
        for (int g = 0; g < gap; g++) {
          // Burst start for this sample after its delay
          if (!pending[c].empty() && pending[c].front().p0 == n && g + 1 == pending[c].front().delay) {
            Event e = pending[c].front();
            pending[c].pop_front();
            top_->i_burst_start_valid = 1;
            top_->i_burst_start =
                ((uint32_t)c << 14) | ((uint32_t)(n & 255) << 6) | (uint32_t)e.weights.bits();
            lrx::BurstStart start;
            start.channel = c;
            start.period = (int)(n & 255);
            start.weights.mask = e.weights.mask;
            start.weights.shifted = e.weights.shifted;
            start.weights.shift = e.weights.shift;
            model_.burst_start(start);
            count_crossing(c);
            add_expected(c, n, e.weights, e.tau);
          }
          if (g + 1 == kSquelchDelay) update_squelch(c);
          drive_ready();
          tick();
          top_->i_burst_start_valid = 0;
        }
      }
    }
    // Drain
    top_->i_ready = 1;
    stall_left_ = 0;
    low_left_ = 0;
    for (int k = 0; k < 4000; k++) {
      top_->i_ready = 1;
      tick();
    }
    close_all(length - 1);
    for (int c = 0; c < kChannels; c++) {
      if (!model_symbols_[c].empty()) {
        fail("ch " + std::to_string(c) + ": " + std::to_string(model_symbols_[c].size()) +
             " symbols of the model never came out");
      }
    }
  }

  void finish() {
    top_->final();
    if (failures == 0) {
      std::printf("PASS\n");
      std::exit(0);
    }
    std::printf("FAIL: %d errors\n", failures);
    std::exit(1);
  }

  uint64_t cycle() const { return cycle_; }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlrx_timing> top_;
  uint64_t cycle_ = 0;
  bool head_seen_ = false;
  uint64_t head_cycle_ = 0;
  uint64_t stalled_since_ = 0;
  int stall_left_ = 0;
  int low_left_ = 0;
  bool first_after_reset_ = false;
  int64_t newest_[kChannels] = {};
  int epoch_ = 0;
  lrx::Timing model_;
  std::deque<lrx::Symbol> model_symbols_[kChannels];
  std::mt19937_64 squelch_rng_;
  uint32_t squelch_ = 0;
  std::vector<int> stored_squelch_[kChannels];

  // The burst detector's squelch of a channel after its sample: long runs open and closed
  void update_squelch(int c) {
    if (std::uniform_int_distribution<int>(0, 15)(squelch_rng_) == 0) squelch_ ^= 1u << c;
    top_->i_squelch_open = squelch_;
  }

  // Sample fields: lane 0 in bits 34:0, lane 1 in 69:35, period 77:70, channel 81:78
  void drive_sample(int c, int64_t n) {
    uint32_t *w = top_->i_sample.data();
    for (int k = 0; k < 3; k++) w[k] = 0;
    auto put = [&](int lsb, int width, uint64_t value) {
      for (int b = 0; b < width; b++) {
        int pos = lsb + b;
        if (value >> b & 1) w[pos / 32] |= 1u << (pos % 32);
      }
    };
    for (int a = 0; a < kAntennas; a++) {
      const Sample &s = signal[c].samples[a][n];
      int lsb = 35 * a;
      put(lsb, 16, (uint16_t)s.q);
      put(lsb + 16, 16, (uint16_t)s.i);
      put(lsb + 32, 3, (uint64_t)s.exponent);
    }
    put(70, 8, (uint64_t)(n & 255));
    put(78, 4, (uint64_t)c);
  }

  void model_push(int c, int64_t n) {
    lrx::MfSample sample;
    sample.channel = c;
    sample.period = (int)(n & 255);
    for (int a = 0; a < kAntennas; a++) {
      const Sample &s = signal[c].samples[a][n];
      sample.lane[a].exponent = s.exponent;
      sample.lane[a].i = s.i;
      sample.lane[a].q = s.q;
    }
    std::vector<lrx::Symbol> out;
    push_with_squelch(model_, sample, out, squelch_ >> c & 1);
    for (const lrx::Symbol &symbol : out) model_symbols_[symbol.channel].push_back(symbol);
  }

  void check_model(const Symbol &got) {
    char msg[400];
    std::deque<lrx::Symbol> &queue = model_symbols_[got.channel];
    if (queue.empty()) {
      std::snprintf(msg, sizeof msg, "ch %d symbol at period %d that the model did not produce",
                    got.channel, got.period);
      fail(msg);
      return;
    }
    lrx::Symbol want = queue.front();
    queue.pop_front();
    model_checked++;
    int want_weights = (want.weights.mask << 4) | (want.weights.shifted << 3) | want.weights.shift;
    bool same = got.burst_start == (int)want.burst_start && got.period == want.period &&
                got.timing == want.timing && got.weights == want_weights;
    for (int a = 0; a < kAntennas; a++) {
      same = same && got.lane[a].exponent == want.lane[a].exponent &&
             got.lane[a].i == want.lane[a].i && got.lane[a].q == want.lane[a].q &&
             got.power[a] == want.power[a];
    }
    if (same_cancel_fields(got, want, msg, sizeof msg)) {
      model_cancel_checked++;
    } else if (msg[0]) {
      fail(msg);
    }
    if (!same) {
      std::snprintf(msg, sizeof msg,
                    "ch %d model: got bs %d per %d A e%d (%d,%d) B e%d (%d,%d) t %d p %d/%d w %02x, "
                    "model bs %d per %d A e%d (%d,%d) B e%d (%d,%d) t %d p %d/%d w %02x",
                    got.channel, got.burst_start, got.period, got.lane[0].exponent, got.lane[0].i,
                    got.lane[0].q, got.lane[1].exponent, got.lane[1].i, got.lane[1].q, got.timing,
                    got.power[0], got.power[1], got.weights, (int)want.burst_start, want.period,
                    want.lane[0].exponent, want.lane[0].i, want.lane[0].q, want.lane[1].exponent,
                    want.lane[1].i, want.lane[1].q, want.timing, want.power[0], want.power[1],
                    want_weights);
      fail(msg);
    }
  }

  // A burst start while another channel is still replaying its buffer
  void count_crossing(int channel) {
    for (int c = 0; c < kChannels; c++) {
      const ChannelCheck &cc = check[c];
      if (c == channel || !cc.any) continue;
      const Expected &e = cc.bursts[cc.current];
      if (!e.truncated && e.next > 0 && e.last_base + 2 < e.p0 + kAcq) {
        starts_during_replay++;
        return;
      }
    }
  }

  void add_expected(int c, int64_t p0, const Weights &weights, double tau) {
    ChannelCheck &cc = check[c];
    if (!cc.bursts.empty() && cc.bursts.back().epoch == epoch_) {
      Expected &prev = cc.bursts.back();
      if (prev.limit < 0) prev.limit = p0;
      if (p0 <= prev.p0 + kAcq) prev.acquires = false;
    }
    Expected e;
    e.p0 = p0;
    e.weights = weights;
    e.limit = -1;
    e.tau = tau;
    e.epoch = epoch_;
    cc.bursts.push_back(e);
  }

  void apply_reset() {
    for (int c = 0; c < kChannels; c++) {
      for (Expected &e : check[c].bursts) {
        e.truncated = true;
        if (e.limit < 0 || e.limit > newest_[c]) e.limit = newest_[c];
      }
      check[c].any = false;
      model_symbols_[c].clear();
    }
    epoch_++;
    model_.reset();
    reset_dut(5);
  }

  static int64_t unwrap(int period, int64_t near) {
    int64_t base = near - (near & 255) + period;
    while (base > near + 128) base -= 256;
    while (base < near - 128) base += 256;
    return base;
  }

  void take_symbol() {
    const uint32_t *w = top_->o_symbol.data();
    auto bits = [&](int lsb, int width) -> uint32_t {
      uint64_t v = 0;
      for (int b = 0; b < width; b++) {
        int pos = lsb + b;
        v |= (uint64_t)((w[pos / 32] >> (pos % 32)) & 1u) << b;
      }
      return (uint32_t)v;
    };
    // squelch 0, replay 1, ready 9:2, slip 17:10, weights 23:18, power A 39:24,
    // power B 55:40, timing 71:56, lane A 106:72, lane B 141:107, period 149:142,
    // burst_start 150, channel 154:151
    Symbol got;
    got.squelch = bits(0, 1);
    got.replay = bits(1, 1);
    got.ready = bits(2, 8);
    got.slip = (int8_t)bits(10, 8);
    got.weights = bits(18, 6);
    for (int a = 0; a < kAntennas; a++) {
      got.power[a] = bits(24 + 16 * a, 16);
      int lsb = 72 + 35 * a;
      got.lane[a].q = (int16_t)bits(lsb, 16);
      got.lane[a].i = (int16_t)bits(lsb + 16, 16);
      got.lane[a].exponent = bits(lsb + 32, 3);
    }
    got.timing = bits(56, 16);
    got.period = bits(142, 8);
    got.burst_start = bits(150, 1);
    got.channel = bits(151, 4);
    check_model(got);
    check_symbol(got);
  }

  void check_symbol(const Symbol &got) {
    char msg[400];
    ChannelCheck &cc = check[got.channel];
    if (got.burst_start) {
      // Move to the next burst that acquires
      size_t next = cc.any ? cc.current + 1 : 0;
      if (cc.any && !cc.bursts[cc.current].truncated) {
        Expected &prev = cc.bursts[cc.current];
        if (prev.limit >= 0 && should_continue(got.channel, prev, prev.limit)) {
          std::snprintf(msg, sizeof msg, "ch %d burst p0 %ld ended early after %ld symbols",
                        got.channel, (long)prev.p0, (long)prev.next);
          fail(msg);
        }
      }
      while (next < cc.bursts.size() &&
             (!cc.bursts[next].acquires || cc.bursts[next].epoch != epoch_))
        next++;
      if (next >= cc.bursts.size()) {
        std::snprintf(msg, sizeof msg, "ch %d unexpected burst start symbol", got.channel);
        fail(msg);
        return;
      }
      cc.current = next;
      cc.any = true;
      Expected &e = cc.bursts[next];
      e.seen = true;
      // Estimate against the exact combined sums
      Sums sums = combined_sums(signal[got.channel], e.weights, e.p0 + 1, e.p0 + kAcq);
      int model = timing_from_sums(sums);
      if (circular_distance(model, got.timing) > kTimingTolerance) {
        std::snprintf(msg, sizeof msg, "ch %d p0 %ld timing %d, model %d", got.channel, (long)e.p0,
                      got.timing, model);
        fail(msg);
      }
      if (e.tau >= 0) {
        int truth = (int)std::lround(e.tau * 65536.0) & 0xFFFF;
        if (circular_distance(truth, got.timing) > 4096) {
          std::snprintf(msg, sizeof msg, "ch %d p0 %ld timing %d far from the burst's own %d",
                        got.channel, (long)e.p0, got.timing, truth);
          fail(msg);
        }
      }
      e.timing = got.timing;
      int offset = (((got.timing >> 14) - (int)(e.p0 & 3)) % 4 + 4) % 4;
      e.base0 = e.p0 - kPre + offset;
      e.next = 0;
    }
    if (!cc.any) {
      std::snprintf(msg, sizeof msg, "ch %d symbol before any burst start symbol", got.channel);
      fail(msg);
      return;
    }
    Expected &e = cc.bursts[cc.current];
    int64_t base = e.base0;
    int step = e.next > 0 ? std::abs(signed_step(e.last_timing, got.timing)) : 0;
    if (e.next > 0) {
      // Position of the next symbol from the estimate of its nominal base sample
      int64_t nominal = e.last_base + 4;
      base = nominal;
      if (nominal > e.p0 + kAcq) {
        int model = sliding_timing(signal[got.channel], e.weights, e.p0, nominal);
        if (circular_distance(model, got.timing) > kTimingTolerance) {
          std::snprintf(msg, sizeof msg, "ch %d symbol %ld sliding timing %d, model %d", got.channel,
                        (long)e.next, got.timing, model);
          fail(msg);
        }
        int64_t position = nominal * 16384 + (e.last_timing & 0x3FFF) + signed_step(e.last_timing, got.timing);
        base = position >> 14;
        if (base != nominal) slips++;
        e.timing = got.timing;
      }
    }
    if (e.limit >= 0 && base + 2 > e.limit) {
      std::snprintf(msg, sizeof msg, "ch %d symbol at %ld beyond the end %ld of burst p0 %ld",
                    got.channel, (long)base, (long)e.limit, (long)e.p0);
      fail(msg);
    }
    Symbol want;
    want.channel = got.channel;
    want.burst_start = e.next == 0;
    want.period = (int)(base & 255);
    want.timing = e.timing;
    want.weights = e.weights.bits();
    for (int a = 0; a < kAntennas; a++) {
      want.lane[a] = interpolate(signal[got.channel].samples[a], base, e.timing);
      e.average[a] = next_average(e.average[a], log_power_of(want.lane[a]), want.burst_start);
      want.power[a] = e.average[a] >> kPowerFraction;
      if (want.power[a] != 0) powers_checked[a]++;
    }
    bool same = got.burst_start == want.burst_start && got.period == want.period &&
                got.timing == want.timing && got.weights == want.weights;
    for (int a = 0; a < kAntennas; a++) {
      same = same && got.lane[a].exponent == want.lane[a].exponent &&
             got.lane[a].i == want.lane[a].i && got.lane[a].q == want.lane[a].q &&
             got.power[a] == want.power[a];
    }
    if (!same) {
      std::snprintf(msg, sizeof msg,
                    "ch %d symbol %ld: got bs %d per %d A e%d (%d,%d) B e%d (%d,%d) t %d p %d/%d "
                    "w %02x, want bs %d per %d A e%d (%d,%d) B e%d (%d,%d) t %d p %d/%d w %02x",
                    got.channel, (long)e.next, got.burst_start, got.period, got.lane[0].exponent,
                    got.lane[0].i, got.lane[0].q, got.lane[1].exponent, got.lane[1].i,
                    got.lane[1].q, got.timing, got.power[0], got.power[1], got.weights,
                    want.burst_start, want.period, want.lane[0].exponent, want.lane[0].i,
                    want.lane[0].q, want.lane[1].exponent, want.lane[1].i, want.lane[1].q,
                    want.timing, want.power[0], want.power[1], want.weights);
      fail(msg);
    }
    // Canceller fields from the timing unit's additions: the slip sums the base
    // steps less 4, a symbol before the replay bound A + K is due there and
    // every later one at its base plus 4, and the squelch is the one stored
    // with the last support sample
    if (e.next > 0) {
      e.slip = (int)(int8_t)(uint8_t)(e.slip + (int)(base - e.last_base) - 4);
    } else {
      e.slip = 0;
    }
    int64_t replay_bound = e.p0 + kAcq + kReplayWait;
    int want_replay = base + kReadyLag < replay_bound;
    int want_ready = (int)((want_replay ? replay_bound : base + kReadyLag) & 255);
    int want_squelch = stored_squelch_[got.channel][base + 2];
    cancel_checked++;
    if (want_replay) replays_checked++;
    if (e.slip != 0) slipped_symbols++;
    if (want_squelch) squelch_open_symbols++;
    if (got.slip != e.slip || got.ready != want_ready || got.replay != want_replay ||
        got.squelch != want_squelch) {
      std::snprintf(msg, sizeof msg,
                    "ch %d symbol %ld at %ld: got slip %d ready %d replay %d squelch %d, want slip "
                    "%d ready %d replay %d squelch %d",
                    got.channel, (long)e.next, (long)base, got.slip, got.ready, got.replay,
                    got.squelch, e.slip, want_ready, want_replay, want_squelch);
      fail(msg);
    }

    // Latency from the last support sample, real-time symbols without a stall
    int64_t last = base + 2;
    if (last >= e.p0 + kAcq + latency_skip_after && last < (int64_t)sample_cycle[got.channel].size()) {
      uint64_t in = sample_cycle[got.channel][last];
      if (stalled_since_ + 100 < in && head_cycle_ >= in) {
        int latency = (int)(head_cycle_ - in);
        int position = (int)(last & 3);
        if (step < 16384) latency_max[position] = std::max(latency_max[position], latency);
        latency_checked++;
        int bound = step < 16384 ? kLatencyBound : kLatencyBoundLargeStep;
        if (step >= 16384) large_steps++;
        if (latency > bound) {
          std::snprintf(msg, sizeof msg, "ch %d symbol at %ld latency %d above %d", got.channel,
                        (long)base, latency, bound);
          fail(msg);
        }
      }
    }
    e.last_base = base;
    e.last_timing = e.timing;
    e.next++;
  }

  // Whether the stream should have gone on past its last symbol before limit
  bool should_continue(int channel, const Expected &e, int64_t limit) {
    int64_t nominal = e.last_base + 4;
    if (nominal <= e.p0 + kAcq) return nominal + 2 <= limit;
    if (nominal + 2 - 2 > limit) return false;
    if (nominal >= (int64_t)signal[channel].samples[0].size()) return false;
    int model = sliding_timing(signal[channel], e.weights, e.p0, nominal);
    int64_t position = nominal * 16384 + (e.last_timing & 0x3FFF) + signed_step(e.last_timing, model);
    int fraction = (int)(position & 0x3FFF);
    if (fraction < 16 || fraction > 16384 - 16) return false;  // too close to call
    return (position >> 14) + 2 <= limit;
  }

  void close_all(int64_t last_sample) {
    char msg[400];
    for (int c = 0; c < kChannels; c++) {
      ChannelCheck &cc = check[c];
      for (size_t b = 0; b < cc.bursts.size(); b++) {
        Expected &e = cc.bursts[b];
        bool acquired_in_time = e.acquires && e.p0 + kAcq <= last_sample;
        if (e.truncated) continue;
        if (acquired_in_time && !e.seen) {
          std::snprintf(msg, sizeof msg, "ch %d burst p0 %ld produced no symbols", c, (long)e.p0);
          fail(msg);
        }
        if (!e.acquires && e.seen) {
          std::snprintf(msg, sizeof msg, "ch %d abandoned burst p0 %ld produced symbols", c,
                        (long)e.p0);
          fail(msg);
        }
        if (e.seen) {
          int64_t limit = e.limit < 0 ? last_sample : e.limit;
          if (should_continue(c, e, limit)) {
            std::snprintf(msg, sizeof msg, "ch %d burst p0 %ld ended early after %ld symbols", c,
                          (long)e.p0, (long)e.next);
            fail(msg);
          }
        }
      }
    }
  }
};

// Scenario helpers
struct Plan {
  std::vector<Burst> bursts[kChannels];
};

// Antenna B of a burst and the weights its burst start carries. The default is
// antenna B silent and the weights of antenna A alone.
struct Diversity {
  double amplitude_b = 0.0;
  double tau_b = 0.0;
  Weights weights;
};

Weights weights_of(int mask, int shifted, int shift) {
  Weights weights;
  weights.mask = mask;
  weights.shifted = shifted;
  weights.shift = shift;
  return weights;
}

void add_burst(Bench &bench, Plan &plan, int channel, int64_t start, double tau, double amplitude,
               int symbols, int delay, bool know_tau = true, double drift = 0.0,
               const Diversity &diversity = Diversity()) {
  plan.bursts[channel].push_back(
      {start, tau, amplitude, symbols, drift, diversity.amplitude_b, diversity.tau_b});
  int64_t p0 = start + 8 + 2;  // two symbols into the ramp
  double truth = std::fmod(tau + (double)(start % 4) / 4.0, 1.0);
  bench.events.push_back({channel, p0, delay, know_tau ? truth : -1.0, diversity.weights});
}

void build(Bench &bench, Plan &plan, int64_t length, double noise, std::mt19937_64 &rng,
           double noise_b = 0.0) {
  const double noise_levels[kAntennas] = {noise, noise_b};
  for (int c = 0; c < kChannels; c++) {
    if (bench.enable >> c & 1) bench.signal[c].build(length, plan.bursts[c], noise_levels, rng);
  }
}

void report(Bench &bench, const char *name) {
  std::printf("%s: cycles %llu, %d symbols against the model, %d and %d nonzero powers on A and B, "
              "%d slips or stuffs, %d starts during a replay, latency checked on %d symbols, max by "
              "grid position:",
              name, (unsigned long long)bench.cycle(), bench.model_checked,
              bench.powers_checked[0], bench.powers_checked[1], bench.slips,
              bench.starts_during_replay, bench.latency_checked);
  for (auto &kv : bench.latency_max) std::printf(" [%d] %d", kv.first, kv.second);
  std::printf("\n");
  std::printf("%s: canceller fields on %d symbols, %d in a replay, %d with a slip, %d with the "
              "squelch open, ",
              name, bench.cancel_checked, bench.replays_checked, bench.slipped_symbols,
              bench.squelch_open_symbols);
  if (HasCancelFields<lrx::Symbol>::value) {
    std::printf("%d against the model\n", bench.model_cancel_checked);
  } else {
    std::printf("not against the model, which does not have them yet\n");
  }
  if (bench.model_checked == 0) fail("no symbol compared with the model");
  if (bench.cancel_checked == 0) fail("no canceller fields checked");
  if (bench.replays_checked == 0) fail("no replay symbol checked");
}

}  // namespace

int main(int argc, char **argv) {
  std::string scenario = "multi";
  uint64_t seed = 1;
  for (int a = 1; a < argc; a++) {
    std::string arg = argv[a];
    if (arg.rfind("+scenario=", 0) == 0) scenario = arg.substr(10);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }
  Verilated::commandArgs(argc, argv);
  std::mt19937_64 rng(seed * 7919 + 17);
  Bench bench(seed);
  Plan plan;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::uniform_int_distribution<int> delay(1, 30);
  double strong = 600000.0;
  double weak = strong / 10.0;  // 20 dB below

  if (scenario == "multi") {
    // Six channels, staggered bursts, mild backpressure
    int64_t length = 1400;
    bench.enable = 0b1010'0110'0101'0000 | 0x3;
    for (int c = 0; c < kChannels; c++) {
      if (!(bench.enable >> c & 1)) continue;
      int64_t start = 100 + 4 * std::uniform_int_distribution<int>(0, 40)(rng);
      while (start + 300 < length) {
        int symbols = std::uniform_int_distribution<int>(40, 120)(rng);
        double amplitude = unit(rng) < 0.5 ? strong : weak;
        add_burst(bench, plan, c, start, unit(rng), amplitude, symbols, delay(rng));
        start += 4 * symbols + 4 * std::uniform_int_distribution<int>(2, 30)(rng);
      }
    }
    // A start during another channel's acquisition and a restart right after acquisition
    add_burst(bench, plan, 1, 1180, 0.3, strong, 40, 5, false);
    bench.ready_low_probability = 0.2;
    bench.ready_low_run_max = 40;
    build(bench, plan, length, 40.0, rng);
    bench.run(length);
    report(bench, "multi");
  } else if (scenario == "all16") {
    // Sixteen simultaneous acquisitions, no backpressure: replay contention and latency
    int64_t length = 760;
    bench.enable = 0xFFFF;
    for (int c = 0; c < kChannels; c++) {
      double tau = (c % 4) * 0.25 + 0.1 * unit(rng);
      add_burst(bench, plan, c, 120, tau, c % 2 ? strong : weak, 100, 7);
      add_burst(bench, plan, c, 120 + 4 * 110, unit(rng), strong, 30, 7);
    }
    build(bench, plan, length, 30.0, rng);
    bench.run(length);
    report(bench, "all16");
  } else if (scenario == "single") {
    // One channel at the minimum spacing: strong burst, then 4 symbols later a
    // 20 dB weaker burst half a symbol away, and a 400-cycle stall at the replay
    int64_t length = 1200;
    bench.enable = 1u << 5;
    double tau = unit(rng);
    add_burst(bench, plan, 5, 100, tau, strong, 120, 7);
    double weak_tau = std::fmod(tau + 0.5, 1.0);
    add_burst(bench, plan, 5, 100 + 4 * 120 + 16, weak_tau, weak, 100, 7);
    bench.stall_at_sample = 100 + 4 * 120 + 16 + 10 + kAcq;
    bench.stall_channel = 5;
    bench.stall_cycles = 400;
    build(bench, plan, length, 30.0, rng);
    bench.run(length);
    report(bench, "single");
  } else if (scenario == "reset") {
    // Reset in the middle of a strong burst, then a weak burst at another timing
    int64_t length = 900;
    bench.enable = (1u << 9) | (1u << 3);
    double tau = unit(rng);
    add_burst(bench, plan, 9, 100, tau, strong, 50, 7);
    add_burst(bench, plan, 3, 120, unit(rng), weak, 30, 20);
    bench.resets.push_back(246);
    add_burst(bench, plan, 9, 316, std::fmod(tau + 0.37, 1.0), weak, 120, 7);
    add_burst(bench, plan, 3, 330, unit(rng), strong, 100, 3);
    bench.ready_low_probability = 0.1;
    bench.ready_low_run_max = 20;
    build(bench, plan, length, 30.0, rng);
    bench.run(length);
    report(bench, "reset");
  } else if (scenario == "grid") {
    // Bursts with the symbol centres at every position of the sample grid
    int64_t length = 1600;
    bench.enable = (1u << 0) | (1u << 15);
    int64_t start = 100;
    for (int position = 0; position < 8; position++) {
      double tau = (position % 4) * 0.25 + 0.02 + 0.2 * unit(rng);
      add_burst(bench, plan, position % 2 ? 15 : 0, start, tau, strong, 80, delay(rng));
      if (position % 2) start += 4 * 80 + 40;
    }
    build(bench, plan, length, 30.0, rng);
    bench.run(length);
    report(bench, "grid");
    for (int position = 0; position < 4; position++) {
      if (!bench.latency_max.count(position)) fail("no latency sample at grid position " +
                                                   std::to_string(position));
    }
  } else if (scenario == "crossing") {
    // A burst start on one channel while another replays, both channels at the
    // minimum spacing of their period
    int64_t length = 700;
    bench.enable = (1u << 4) | (1u << 11);
    add_burst(bench, plan, 4, 100, unit(rng), strong, 120, 7);
    add_burst(bench, plan, 11, 100 + 96 + 1, unit(rng), weak, 100, 7);
    add_burst(bench, plan, 4, 100 + 4 * 120 + 16, unit(rng), weak, 30, 7);
    build(bench, plan, length, 30.0, rng);
    bench.run(length);
    report(bench, "crossing");
    if (bench.starts_during_replay == 0) fail("no burst start during another channel's replay");
  } else if (scenario == "drift") {
    // Symbol clocks off by +-1/500 on four channels: the position slips and stuffs,
    // and the estimate wraps across the symbol boundary
    int64_t length = 2400;
    bench.enable = 0x1111;
    for (int c = 0; c < kChannels; c += 4) {
      double drift = (c / 4 % 2 ? 1.0 : -1.0) / 500.0;
      add_burst(bench, plan, c, 100 + 4 * c, unit(rng), c == 8 ? weak : strong, 500, delay(rng), false,
                drift);
    }
    bench.ready_low_probability = 0.1;
    bench.ready_low_run_max = 30;
    build(bench, plan, length, 30.0, rng);
    bench.run(length);
    report(bench, "drift");
    if (bench.slips < 8) fail("too few slips and stuffs to test the tracking");
  } else if (scenario == "diversity") {
    // Both antennas with independent noise on four channels: equal antennas,
    // B weaker and shifted, A weaker and shifted, B alone, and A alone while B
    // carries a stronger burst half a symbol away, which must not move the timing
    int64_t length = 1500;
    bench.enable = (1u << 1) | (1u << 6) | (1u << 9) | (1u << 14);
    double b_weak = 1.0 / std::sqrt(8.0);  // 9 dB below A
    add_burst(bench, plan, 1, 100, unit(rng), weak, 110, delay(rng), true, 0.0,
              {weak, 0.0, weights_of(3, 1, 0)});
    add_burst(bench, plan, 1, 100 + 4 * 130, unit(rng), strong, 120, delay(rng), true, 0.0,
              {strong * b_weak, 0.0, weights_of(3, 1, 3)});
    add_burst(bench, plan, 6, 140, unit(rng), weak, 150, delay(rng), true, 0.0,
              {strong, 0.0, weights_of(3, 0, 2)});
    add_burst(bench, plan, 6, 140 + 4 * 170, unit(rng), strong, 100, delay(rng), true, 0.0,
              {strong, 0.0, weights_of(3, 1, 7)});
    add_burst(bench, plan, 9, 180, unit(rng), weak / 4.0, 120, delay(rng), true, 0.0,
              {strong, 0.0, weights_of(2, 0, 0)});
    add_burst(bench, plan, 9, 180 + 4 * 140, unit(rng), strong, 100, delay(rng), true, 0.0,
              {weak, 0.0, weights_of(1, 0, 0)});
    add_burst(bench, plan, 14, 220, unit(rng), weak, 120, delay(rng), true, 0.0,
              {strong, 0.5, weights_of(1, 0, 0)});
    add_burst(bench, plan, 14, 220 + 4 * 140, unit(rng), strong, 100, delay(rng), true, 0.0,
              {strong, 0.0, weights_of(2, 0, 0)});
    bench.ready_low_probability = 0.1;
    bench.ready_low_run_max = 30;
    build(bench, plan, length, 30.0, rng, 60.0);
    bench.run(length);
    report(bench, "diversity");
    if (bench.powers_checked[1] == 0) fail("no nonzero power on antenna B");
  } else if (scenario == "diversity16") {
    // Sixteen simultaneous acquisitions on both antennas with every kind of weights
    int64_t length = 760;
    bench.enable = 0xFFFF;
    for (int c = 0; c < kChannels; c++) {
      double tau = (c % 4) * 0.25 + 0.1 * unit(rng);
      int mask = 1 + c % 3;
      int shift = mask == 3 ? c % 8 : 0;
      Diversity diversity{c % 2 ? weak : strong, 0.0, weights_of(mask, c / 8, shift)};
      add_burst(bench, plan, c, 120, tau, c % 2 ? strong : weak, 100, 7, true, 0.0, diversity);
      diversity.weights = weights_of(3, 1 - c / 8, (c + 3) % 8);
      add_burst(bench, plan, c, 120 + 4 * 110, unit(rng), strong, 30, 7, true, 0.0, diversity);
    }
    build(bench, plan, length, 30.0, rng, 45.0);
    bench.run(length);
    report(bench, "diversity16");
    if (bench.powers_checked[1] == 0) fail("no nonzero power on antenna B");
  } else {
    fail("unknown scenario " + scenario);
  }
  bench.finish();
  return 0;
}
