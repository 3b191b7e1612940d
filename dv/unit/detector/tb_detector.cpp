// Detector unit test: D8PSK bursts at fixed frequency offsets on all channels, one antenna then two
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlrx_detector.h"
#include "detector_model.h"
#include "verilated.h"

using lrx_model::Decision;
using lrx_model::Lane;
using lrx_model::Symbol;
using lrx_model::Weights;
using lrx_model::kAntennas;

namespace {

constexpr int kChannels = 16;
constexpr double kSymbolRate = 10500.0;
constexpr uint64_t kWatchdogCycles = 3000000;
constexpr int kUnchecked = 99;

template <typename Wide>
void set_field(Wide &word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      word[index / 32] |= mask;
    } else {
      word[index / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_field(const Wide &word, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    value |= uint64_t((word[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

int to_signed(uint64_t value, int width) {
  return int(lrx_model::wrap_signed(int64_t(value), width));
}

// weights_t, LSB first: shift 3, shifted 1, mask 2
constexpr int kWeightsW = 6;
constexpr int kLaneW = 35;

template <typename Wide>
void pack_weights(Wide &word, int lsb, const Weights &w) {
  set_field(word, lsb, 3, w.shift);
  set_field(word, lsb + 3, 1, w.shifted);
  set_field(word, lsb + 4, 2, w.mask);
}

template <typename Wide>
Weights unpack_weights(const Wide &word, int lsb) {
  Weights w;
  w.shift = int(get_field(word, lsb, 3));
  w.shifted = int(get_field(word, lsb + 3, 1));
  w.mask = int(get_field(word, lsb + 4, 2));
  return w;
}

// symbol_t, LSB first: the canceller's fields (squelch 1, replay 1, ready 8,
// slip 8), which the detector does not read and which stay zero, then weights 6,
// power A 16, power B 16, timing 16, lane A (q 16, i 16, exponent 3), lane B,
// period 8, burst_start 1, channel 4
constexpr int kCancellerFieldsW = 18;

template <typename Wide>
void pack_symbol(Wide &word, const Symbol &s) {
  const int base = kCancellerFieldsW;
  set_field(word, 0, kCancellerFieldsW, 0);
  pack_weights(word, base, s.weights);
  for (int a = 0; a < kAntennas; a++) set_field(word, base + kWeightsW + 16 * a, 16, s.power[a]);
  set_field(word, base + 38, 16, s.timing);
  for (int a = 0; a < kAntennas; a++) {
    const int lsb = base + 54 + kLaneW * a;
    set_field(word, lsb, 16, uint16_t(s.lane[a].q));
    set_field(word, lsb + 16, 16, uint16_t(s.lane[a].i));
    set_field(word, lsb + 32, 3, s.lane[a].exponent);
  }
  set_field(word, base + 124, 8, s.period);
  set_field(word, base + 132, 1, s.burst_start);
  set_field(word, base + 133, 4, s.channel);
}

// decision_t, LSB first: weights 6, power A 16, power B 16, timing 16, frequency 16,
// diff_phase 16, margin_up 1, margin 4, bits 3, period 8, burst_start 1, channel 4
template <typename Wide>
Decision unpack_decision(const Wide &word) {
  Decision d;
  d.weights = unpack_weights(word, 0);
  for (int a = 0; a < kAntennas; a++) d.power[a] = int(get_field(word, kWeightsW + 16 * a, 16));
  d.timing = int(get_field(word, 38, 16));
  d.frequency = to_signed(get_field(word, 54, 16), 16);
  d.diff_phase = to_signed(get_field(word, 70, 16), 16);
  d.margin_up = get_field(word, 86, 1);
  d.margin = int(get_field(word, 87, 4));
  d.bits = int(get_field(word, 91, 3));
  d.period = int(get_field(word, 94, 8));
  d.burst_start = get_field(word, 102, 1);
  d.channel = int(get_field(word, 103, 4));
  return d;
}

// Release 1.0 differential product of antenna A alone, exponents ignored
void release_product(const Lane &symbol, const Lane &reference, bool fresh, int64_t &z_i,
                     int64_t &z_q) {
  const int64_t ref_i = fresh ? 16384 : reference.i;
  const int64_t ref_q = fresh ? 0 : reference.q;
  z_i = int64_t(symbol.i) * ref_i + int64_t(symbol.q) * ref_q;
  z_q = int64_t(symbol.q) * ref_i - int64_t(symbol.i) * ref_q;
}

// One burst on one channel: a known frequency offset and a transmitted sector per symbol
// Antenna set-ups of the two-antenna bursts
enum Scenario { kSingle, kEqual, kShifted, kOutsideMask, kScenarios };
const char *const kScenarioNames[kScenarios] = {"antenna A alone", "equal branches",
                                                "shifted branch", "branch outside the mask"};

struct Burst {
  double frequency_hz = 0;
  double phase[kAntennas] = {};
  double amplitude[kAntennas] = {20000, 20000};
  int exponent[kAntennas] = {};
  int symbols_sent = 0;
  int length = 0;
  int power[kAntennas] = {};
  int period = 0;
  Scenario scenario = kSingle;
  Weights weights;
  bool active = false;
};

struct ChannelStats {
  int checked_bits = 0;
  int bit_errors = 0;
  int offset_symbols = 0;
  int offset_changes = 0;
  int last_offset = -1;
  int unwrap_steps = 0;
  int estimate_misses = 0;
};

// Decisions checked per scenario, and two-antenna symbols whose product scales differ
struct ScenarioStats {
  uint64_t decisions = 0;
  uint64_t scale_differences = 0;
};

const double kOffsets[] = {0.0, 500.0, -500.0, 600.0, -600.0, 650.0, -650.0};

// Places o = (c + 4096) mod 8192 of the burst start symbols of single-antenna bursts: both edges, both sides of
// each margin step, the sector centre (e = 4096, up side) and the saturation limit e = 3840
const int kEdgePlaces[] = {0,    1,    255,  256,  257,  511,  512,  3839, 3840, 4095,
                           4096, 4097, 4352, 4353, 7680, 7936, 7937, 8191};
constexpr int kEdgePlaceCount = sizeof kEdgePlaces / sizeof kEdgePlaces[0];

// Margin coverage of the decisions compared, read from their own corrected angle
struct MarginStats {
  uint64_t by_margin[16] = {};
  uint64_t on_edge = 0;         // o = 0
  uint64_t at_centre = 0;       // o = 4096, e = 4096 on the up side
  uint64_t on_step_down = 0;    // e a nonzero multiple of 256 below the centre
  uint64_t on_step_up = 0;      // e a multiple of 256 above the centre, below 4096
  uint64_t at_saturation = 0;   // e = 3840, the first distance of margin 15
  uint64_t places_hit = 0;
  uint64_t two_antenna = 0;
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vlrx_detector>(context.get());

  // +tb_seed=N picks another stimulus, the default is fixed
  uint64_t seed = 0x5eed0d37;
  for (int arg = 1; arg < argc; arg++) {
    const std::string text = argv[arg];
    if (text.rfind("+tb_seed=", 0) == 0) seed = std::stoull(text.substr(9));
  }
  std::mt19937_64 rng(seed);
  std::normal_distribution<double> gauss(0.0, 1.0);
  auto uniform = [&](int low, int high) {
    return int(std::uniform_int_distribution<int>(low, high)(rng));
  };

  lrx_model::DetectorModel model;
  // Burst start symbols are decided from their own lane alone, so a model of its own finds their angles
  lrx_model::DetectorModel probe;
  MarginStats margin_stats;
  int edge_place_index = 0;
  int placed_symbols = 0;
  std::deque<Decision> expected[kChannels];
  std::deque<uint64_t> accept_cycle[kChannels];
  uint64_t min_latency = ~0ull;
  int resets_done = 0;
  bool first_after_reset = false;
  std::deque<int> truth[kChannels];
  std::deque<double> truth_frequency[kChannels];
  std::deque<Scenario> truth_scenario[kChannels];
  Lane previous_a[kChannels];
  Lane previous_b[kChannels];
  bool previous_stored[kChannels] = {};
  Burst bursts[kChannels];
  ChannelStats stats[kChannels];
  int offset_index = 0;
  uint16_t enable = 0xFFFF;

  uint64_t cycle = 0;
  uint64_t accepted = 0;
  uint64_t compared = 0;
  uint64_t back_to_back = 0;
  uint64_t stalls = 0;
  uint64_t unwrap_events = 0;
  uint64_t dropped_disabled = 0;
  int failures = 0;
  int last_channel = -1;
  bool last_accepted = false;

  auto fail = [&](const std::string &message) {
    if (failures < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, message.c_str());
    failures++;
  };

  // The first kSingleSymbols symbols are release 1.0 traffic: antenna A alone,
  // antenna B disabled with zero samples and power
  const uint64_t kSingleSymbols = 120000;
  const uint64_t total_symbols = 200000;
  ScenarioStats scenario_stats[kScenarios];
  uint64_t release_products = 0;

  auto start_burst = [&](int channel) {
    Burst &b = bursts[channel];
    b.frequency_hz = kOffsets[offset_index++ % 7];
    b.symbols_sent = 0;
    b.length = uniform(60, 200);
    b.period = uniform(0, 255);
    b.active = true;
    b.scenario = accepted < kSingleSymbols ? kSingle : Scenario(uniform(kEqual, kScenarios - 1));
    b.weights = Weights{};
    for (int a = 0; a < kAntennas; a++) {
      b.phase[a] = std::uniform_real_distribution<double>(0, 2 * M_PI)(rng);
      b.amplitude[a] = uniform(3000, 30000);
      b.exponent[a] = uniform(0, 7);
      b.power[a] = uniform(0, 65535);
    }
    switch (b.scenario) {
      case kSingle:
        b.amplitude[1] = 0;
        b.exponent[1] = 0;
        b.power[1] = 0;
        break;
      case kEqual:
        b.weights.mask = 3;
        b.weights.shifted = uniform(0, 1);
        break;
      case kShifted:
        b.weights.mask = 3;
        b.weights.shifted = uniform(0, 1);
        b.weights.shift = uniform(1, 7);
        break;
      default:
        // The other antenna carries large random values, which must not count
        b.weights.mask = 1 << uniform(0, 1);
        break;
    }
    stats[channel].last_offset = -1;
  };

  auto next_symbol = [&](int channel) {
    Burst &b = bursts[channel];
    if (!b.active || b.symbols_sent >= b.length) start_burst(channel);
    Symbol s;
    s.channel = channel;
    s.burst_start = b.symbols_sent == 0;
    s.weights = b.weights;
    const int sector = uniform(0, 7);
    for (int a = 0; a < kAntennas; a++) {
      if (!s.burst_start) {
        b.phase[a] += sector * M_PI / 4.0 + 2.0 * M_PI * b.frequency_hz / kSymbolRate;
      }
      // The block exponent moves now and then inside a two-antenna burst
      if (b.scenario != kSingle && uniform(0, 15) == 0) b.exponent[a] = uniform(0, 7);
      Lane &lane = s.lane[a];
      if (b.scenario == kOutsideMask && !(b.weights.mask >> a & 1)) {
        lane.i = uniform(-32768, 32767);
        lane.q = uniform(-32768, 32767);
      } else {
        const double noise = 0.02 * b.amplitude[a];
        const double i = b.amplitude[a] * std::cos(b.phase[a]) + noise * gauss(rng);
        const double q = b.amplitude[a] * std::sin(b.phase[a]) + noise * gauss(rng);
        lane.i = std::max(-32768, std::min(32767, int(std::lround(i))));
        lane.q = std::max(-32768, std::min(32767, int(std::lround(q))));
      }
      lane.exponent = b.exponent[a];
      s.power[a] = b.power[a];
    }
    // The burst start of a single-antenna burst is placed exactly at the next place of kEdgePlaces, in a random
    // sector: the lane is searched around the wanted angle until the decided angle is the wanted one
    if (s.burst_start && b.scenario == kSingle) {
      const int place = kEdgePlaces[edge_place_index++ % kEdgePlaceCount];
      const int wanted = (place - 4096 + 8192 * uniform(0, 7)) & 0xFFFF;
      const double angle = 2.0 * M_PI * wanted / 65536.0;
      const double amplitude = b.amplitude[0];
      bool found = false;
      for (int step = 0; step < 400 && !found; step++) {
        Symbol trial = s;
        trial.channel = 0;
        trial.lane[0].i = std::max(-32768, std::min(32767, int(std::lround(amplitude * std::cos(angle))) +
                                                               (step % 20) - 10));
        trial.lane[0].q = std::max(-32768, std::min(32767, int(std::lround(amplitude * std::sin(angle))) +
                                                               (step / 20) - 10));
        const Decision d = probe.process(trial);
        if ((d.diff_phase & 0xFFFF) == wanted) {
          s.lane[0] = trial.lane[0];
          b.phase[0] = angle;
          found = true;
        }
      }
      if (found) placed_symbols++;
    }
    s.period = (b.period + 4 * b.symbols_sent) & 255;
    s.timing = uniform(0, 65535);
    b.symbols_sent++;
    truth[channel].push_back(s.burst_start ? -1 : sector);
    truth_frequency[channel].push_back(b.frequency_hz);
    truth_scenario[channel].push_back(b.scenario);
    return s;
  };

  // Traffic: runs of one channel (replay) or single symbols of random channels
  Symbol pending;
  bool pending_valid = false;
  int run_channel = 0;
  int run_left = 0;
  uint64_t reset_at = 40000;
  uint64_t disable_at = 70000;
  int reset_cycles = 0;
  int disabled_channel = 5;
  int disable_left = 0;

  auto clear_after_reset = [&]() {
    model.reset();
    for (int c = 0; c < kChannels; c++) {
      expected[c].clear();
      accept_cycle[c].clear();
      truth[c].clear();
      truth_frequency[c].clear();
      truth_scenario[c].clear();
      bursts[c].active = false;
      previous_stored[c] = false;
    }
    pending_valid = false;
    run_left = 0;
    resets_done++;
    first_after_reset = true;
  };

  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  dut->i_ready = 0;
  dut->i_enable = enable;
  dut->eval();
  for (int n = 0; n < 4; n++) {
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
  }
  dut->i_rst_n = 1;

  while (accepted < total_symbols || [&] {
    for (int c = 0; c < kChannels; c++)
      if (!expected[c].empty()) return true;
    return false;
  }()) {
    if (++cycle > kWatchdogCycles) {
      std::printf("FAIL: watchdog after %llu cycles\n", (unsigned long long)cycle);
      return 1;
    }

    // Reset in mid-traffic
    if (accepted == reset_at && reset_cycles == 0) {
      reset_cycles = 3;
      reset_at = 0;
    }
    if (reset_cycles > 0) {
      dut->i_rst_n = 0;
      reset_cycles--;
      if (reset_cycles == 0) clear_after_reset();
    } else {
      dut->i_rst_n = 1;
    }

    // Channel disable: symbols of the channel are dropped, state cleared
    if (accepted == disable_at && disable_left == 0 && dut->i_rst_n) {
      disable_left = 400;
      // Once among antenna A alone and once among two-antenna bursts
      disable_at = disable_at < kSingleSymbols ? kSingleSymbols + 30000 : 0;
      // Symbols already inside the pipeline meet the cleared state: not defined, not checked
      for (Decision &d : expected[disabled_channel]) d.unwrap_step = kUnchecked;
      // The timing unit restarts a channel with a burst start after an enable
      bursts[disabled_channel].active = false;
    }
    if (disable_left > 0) {
      if (--disable_left == 0) enable |= uint16_t(1u << disabled_channel);
      else enable &= uint16_t(~(1u << disabled_channel));
    }
    dut->i_enable = enable;

    // Source
    if (!pending_valid && accepted < total_symbols && dut->i_rst_n) {
      if (disable_left > 0 && disable_left < 300 && uniform(0, 19) == 0) {
        // A symbol of the disabled channel, which must be dropped
        run_channel = disabled_channel;
        run_left = 1;
        pending = next_symbol(run_channel);
        pending_valid = true;
        run_left--;
      } else if (first_after_reset || uniform(0, 99) < 75) {
        if (run_left == 0) {
          if (uniform(0, 9) < 3) {
            run_channel = uniform(0, kChannels - 1);
            run_left = uniform(2, 30);
          } else {
            run_channel = uniform(0, kChannels - 1);
            run_left = 1;
          }
        }
        pending = next_symbol(run_channel);
        pending_valid = true;
        run_left--;
      }
    }
    dut->i_valid = pending_valid && dut->i_rst_n;
    if (pending_valid) pack_symbol(dut->i_symbol, pending);

    // Sink with random backpressure
    dut->i_ready = cycle < 100 || uniform(0, 99) < 70;
    dut->eval();

    const bool in_fire = dut->i_rst_n && dut->i_valid && dut->o_ready;
    const bool out_fire = dut->i_rst_n && dut->o_valid && dut->i_ready;
    if (dut->i_rst_n && dut->o_valid && !dut->i_ready) stalls++;

    if (out_fire) {
      const Decision got = unpack_decision(dut->o_decision);
      if (expected[got.channel].empty()) {
        fail("unexpected decision on channel " + std::to_string(got.channel));
      } else {
        const Decision want = expected[got.channel].front();
        expected[got.channel].pop_front();
        min_latency = std::min(min_latency, cycle - accept_cycle[got.channel].front());
        accept_cycle[got.channel].pop_front();
        const int sector_truth = truth[got.channel].front();
        const double f_truth = truth_frequency[got.channel].front();
        const Scenario scenario = truth_scenario[got.channel].front();
        truth[got.channel].pop_front();
        truth_frequency[got.channel].pop_front();
        truth_scenario[got.channel].pop_front();
        const bool check = want.unwrap_step != kUnchecked;
        if (check) {
          compared++;
          scenario_stats[scenario].decisions++;
        }
        if (check && (got.bits != want.bits || got.margin != want.margin ||
            got.margin_up != want.margin_up || got.diff_phase != want.diff_phase ||
            got.frequency != want.frequency || got.burst_start != want.burst_start ||
            got.period != want.period || got.timing != want.timing || got.power != want.power ||
            !(got.weights == want.weights))) {
          char text[320];
          std::snprintf(text, sizeof text,
                        "ch %d %s mismatch: bits %d/%d margin %d/%d up %d/%d phase %d/%d freq %d/%d "
                        "bs %d/%d period %d/%d power %d,%d/%d,%d mask %d/%d shift %d/%d",
                        got.channel, kScenarioNames[scenario], got.bits, want.bits, got.margin,
                        want.margin, int(got.margin_up), int(want.margin_up), got.diff_phase,
                        want.diff_phase, got.frequency, want.frequency, got.burst_start,
                        want.burst_start, got.period, want.period, got.power[0], got.power[1],
                        want.power[0], want.power[1], got.weights.mask, want.weights.mask,
                        got.weights.shift, want.weights.shift);
          fail(text);
        }

        // Margin coverage from the decision's own angle and estimate
        if (check) {
          const int o = (got.diff_phase - got.frequency + 4096) & 0x1FFF;
          const int e = o >= 4096 ? 8192 - o : o;
          margin_stats.by_margin[got.margin]++;
          if (o == 0) margin_stats.on_edge++;
          if (o == 4096) margin_stats.at_centre++;
          if (o < 4096 && e > 0 && e % 256 == 0) margin_stats.on_step_down++;
          if (o > 4096 && e % 256 == 0) margin_stats.on_step_up++;
          if (e == 3840) margin_stats.at_saturation++;
          if (got.burst_start && scenario == kSingle)
            for (int place : kEdgePlaces)
              if (o == place) margin_stats.places_hit++;
          if (scenario != kSingle && got.margin < 15) margin_stats.two_antenna++;
        }

        // Independent check against the transmitted symbols, once 16 terms are in the window
        ChannelStats &st = stats[got.channel];
        if (got.burst_start) st.last_offset = -1;
        st.offset_symbols = got.burst_start ? 0 : st.offset_symbols + 1;
        if (check && sector_truth >= 0 && st.offset_symbols > 16) {
          int decided = 0;
          for (int s = 0; s < 8; s++)
            if (lrx_model::gray_of_sector(s) == got.bits) decided = s;
          const int offset = (decided - sector_truth + 8) % 8;
          const double f_units = f_truth / kSymbolRate * 65536.0;
          double error = std::fmod(got.frequency - f_units + 4.5 * 8192.0 + 8 * 8192.0, 8192.0) - 4096.0;
          if (std::fabs(error) > 400) st.estimate_misses++;
          if (st.last_offset >= 0 && offset != st.last_offset) st.offset_changes++;
          st.last_offset = offset;
          st.checked_bits++;
          if (std::fabs(f_truth) <= 500.0 && offset != 0) {
            st.bit_errors++;
            if (st.bit_errors < 4)
              std::printf("bit error ch %d symbol %d offset %d f %.0f freq %d phase %d\n", got.channel,
                          st.offset_symbols, offset, f_truth, got.frequency, got.diff_phase);
          }
        }
      }
    }

    if (in_fire) {
      accepted++;
      if (last_accepted && last_channel == pending.channel) back_to_back++;
      if (enable & (1u << pending.channel)) {
        Decision d = model.process(pending);
        // Antenna A alone with no shift must give the release 1.0 product
        const int c = pending.channel;
        if (pending.weights.mask == 1 && pending.weights.shift == 0) {
          int64_t z_i = 0;
          int64_t z_q = 0;
          release_product(pending.lane[0], previous_a[c],
                          pending.burst_start || !previous_stored[c], z_i, z_q);
          release_products++;
          if (z_i != model.last_product_i() || z_q != model.last_product_q())
            fail("model product differs from the release 1.0 product on channel " +
                 std::to_string(c));
        }
        if (pending.weights.mask == 3) {
          const bool fresh = pending.burst_start || !previous_stored[c];
          const int scale_a = pending.lane[0].exponent + (fresh ? 0 : previous_a[c].exponent) -
                              (pending.weights.shifted == 0 ? pending.weights.shift : 0);
          const int scale_b = pending.lane[1].exponent + (fresh ? 0 : previous_b[c].exponent) -
                              (pending.weights.shifted == 1 ? pending.weights.shift : 0);
          if (scale_a != scale_b) scenario_stats[bursts[c].scenario].scale_differences++;
        }
        previous_a[c] = pending.lane[0];
        previous_b[c] = pending.lane[1];
        previous_stored[c] = true;
        if (d.unwrap_step != 0) unwrap_events++;
        expected[pending.channel].push_back(d);
        accept_cycle[pending.channel].push_back(cycle);
        if (first_after_reset) std::printf("detector: symbol taken in the first cycle after reset\n");
      } else {
        truth[pending.channel].pop_back();
        truth_frequency[pending.channel].pop_back();
        truth_scenario[pending.channel].pop_back();
        bursts[pending.channel].active = false;
        dropped_disabled++;
      }
      last_channel = pending.channel;
      pending_valid = false;
    }
    last_accepted = in_fire;
    if (dut->i_rst_n) first_after_reset = false;

    // Disabled channel: the model state is cleared, as in the design
    for (int c = 0; c < kChannels; c++) {
      if (!(enable & (1u << c))) {
        model.clear_channel(c);
        previous_stored[c] = false;
      }
    }

    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
  }

  int total_estimate_misses = 0;
  int total_bit_errors = 0;
  int total_offset_changes = 0;
  int total_checked = 0;
  for (int c = 0; c < kChannels; c++) {
    total_estimate_misses += stats[c].estimate_misses;
    total_bit_errors += stats[c].bit_errors;
    total_offset_changes += stats[c].offset_changes;
    total_checked += stats[c].checked_bits;
  }
  std::printf("detector: %llu symbols in, %llu decisions compared, %llu back-to-back same-channel, "
              "%llu stall cycles, %llu unwrap branch steps, %llu dropped while disabled, %llu cycles\n",
              (unsigned long long)accepted, (unsigned long long)compared,
              (unsigned long long)back_to_back, (unsigned long long)stalls,
              (unsigned long long)unwrap_events, (unsigned long long)dropped_disabled,
              (unsigned long long)cycle);
  std::printf("detector: %d symbols checked against the transmitter: %d estimates off every branch "
              "by more than 400 units, %d bit errors at |f| <= 500 Hz, %d sector slips\n",
              total_checked, total_estimate_misses, total_bit_errors, total_offset_changes);
  std::printf("detector: latency %llu cycles from the input handshake to the output handshake, %d mid-traffic resets\n",
              (unsigned long long)min_latency, resets_done);
  for (int n = 0; n < kScenarios; n++) {
    std::printf("detector: %-24s %7llu decisions compared, %6llu with unequal product scales\n",
                kScenarioNames[n], (unsigned long long)scenario_stats[n].decisions,
                (unsigned long long)scenario_stats[n].scale_differences);
    if (scenario_stats[n].decisions < 10000)
      fail(std::string("too few decisions with ") + kScenarioNames[n]);
  }
  std::printf("detector: margins 0 to 15:");
  for (uint64_t count : margin_stats.by_margin) std::printf(" %llu", (unsigned long long)count);
  std::printf("\ndetector: %d burst starts placed, %llu decided at their place: %llu on an edge, %llu at a "
              "centre, %llu on a step below and %llu above the centre, %llu at e = 3840, %llu two-antenna "
              "decisions below margin 15\n",
              placed_symbols, (unsigned long long)margin_stats.places_hit,
              (unsigned long long)margin_stats.on_edge, (unsigned long long)margin_stats.at_centre,
              (unsigned long long)margin_stats.on_step_down, (unsigned long long)margin_stats.on_step_up,
              (unsigned long long)margin_stats.at_saturation, (unsigned long long)margin_stats.two_antenna);
  for (int m = 0; m < 16; m++)
    if (margin_stats.by_margin[m] == 0) fail("no decision with margin " + std::to_string(m));
  if (placed_symbols < 10 * kEdgePlaceCount) fail("too few burst starts placed on the margin rule's limits");
  if (margin_stats.on_edge == 0) fail("no decision exactly on a sector edge");
  if (margin_stats.at_centre == 0) fail("no decision exactly at a sector centre");
  if (margin_stats.on_step_down == 0 || margin_stats.on_step_up == 0)
    fail("no decision exactly on a margin step on both sides");
  if (margin_stats.at_saturation == 0) fail("no decision at the saturation limit");
  if (margin_stats.two_antenna < 1000) fail("too few two-antenna decisions below margin 15");
  std::printf("detector: %llu model products equal to the release 1.0 product\n",
              (unsigned long long)release_products);
  if (release_products < 100000) fail("too few products checked against release 1.0");
  for (Scenario n : {kEqual, kShifted})
    if (scenario_stats[n].scale_differences < 1000)
      fail(std::string("too few unequal product scales with ") + kScenarioNames[n]);
  if (resets_done != 1) fail("the mid-traffic reset did not happen");
  if (back_to_back < 1000) fail("too few back-to-back same-channel symbols");
  if (stalls < 1000) fail("too little backpressure");
  if (unwrap_events == 0) fail("unwrapping never moved an estimate to another branch");
  if (dropped_disabled == 0) fail("no symbol of a disabled channel was offered");
  if (total_estimate_misses > 0) fail("frequency estimates away from the true offset");
  if (total_bit_errors > 0) fail("decisions differ from the transmitted symbols");
  if (total_offset_changes > 0) fail("the sector offset changed inside a burst");
  if (total_checked < 50000) fail("too few symbols checked against the transmitter");
  dut->final();
  if (failures) {
    std::printf("FAIL: %d errors\n", failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
