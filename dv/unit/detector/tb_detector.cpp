// Detector unit test: D8PSK bursts at fixed frequency offsets on all channels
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
using lrx_model::Symbol;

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

// symbol_t, LSB first: power 16, timing 16, q 16, i 16, exponent 3, period 8, burst_start 1, channel 4
template <typename Wide>
void pack_symbol(Wide &word, const Symbol &s) {
  set_field(word, 0, 16, s.power);
  set_field(word, 16, 16, s.timing);
  set_field(word, 32, 16, uint16_t(s.q));
  set_field(word, 48, 16, uint16_t(s.i));
  set_field(word, 64, 3, s.exponent);
  set_field(word, 67, 8, s.period);
  set_field(word, 75, 1, s.burst_start);
  set_field(word, 76, 4, s.channel);
}

// decision_t, LSB first: power 16, timing 16, frequency 16, diff_phase 16, bits 3, period 8, burst_start 1, channel 4
template <typename Wide>
Decision unpack_decision(const Wide &word) {
  Decision d;
  d.power = int(get_field(word, 0, 16));
  d.timing = int(get_field(word, 16, 16));
  d.frequency = to_signed(get_field(word, 32, 16), 16);
  d.diff_phase = to_signed(get_field(word, 48, 16), 16);
  d.bits = int(get_field(word, 64, 3));
  d.period = int(get_field(word, 67, 8));
  d.burst_start = get_field(word, 75, 1);
  d.channel = int(get_field(word, 76, 4));
  return d;
}

// One burst on one channel: a known frequency offset and a transmitted sector per symbol
struct Burst {
  double frequency_hz = 0;
  double phase = 0;
  double amplitude = 20000;
  int exponent = 0;
  int symbols_sent = 0;
  int length = 0;
  int power = 0;
  int period = 0;
  bool active = false;
  std::deque<int> sent_sectors;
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

const double kOffsets[] = {0.0, 500.0, -500.0, 600.0, -600.0, 650.0, -650.0};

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
  std::deque<Decision> expected[kChannels];
  std::deque<uint64_t> accept_cycle[kChannels];
  uint64_t min_latency = ~0ull;
  int resets_done = 0;
  bool first_after_reset = false;
  std::deque<int> truth[kChannels];
  std::deque<double> truth_frequency[kChannels];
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

  auto start_burst = [&](int channel) {
    Burst &b = bursts[channel];
    b.frequency_hz = kOffsets[offset_index++ % 7];
    b.phase = std::uniform_real_distribution<double>(0, 2 * M_PI)(rng);
    b.amplitude = uniform(3000, 30000);
    b.exponent = uniform(0, 7);
    b.symbols_sent = 0;
    b.length = uniform(60, 200);
    b.power = uniform(0, 65535);
    b.period = uniform(0, 255);
    b.active = true;
    stats[channel].last_offset = -1;
  };

  auto next_symbol = [&](int channel) {
    Burst &b = bursts[channel];
    if (!b.active || b.symbols_sent >= b.length) start_burst(channel);
    Symbol s;
    s.channel = channel;
    s.burst_start = b.symbols_sent == 0;
    const int sector = uniform(0, 7);
    if (!s.burst_start) {
      b.phase += sector * M_PI / 4.0 + 2.0 * M_PI * b.frequency_hz / kSymbolRate;
    }
    const double noise = 0.02 * b.amplitude;
    double i = b.amplitude * std::cos(b.phase) + noise * gauss(rng);
    double q = b.amplitude * std::sin(b.phase) + noise * gauss(rng);
    s.i = std::max(-32768, std::min(32767, int(std::lround(i))));
    s.q = std::max(-32768, std::min(32767, int(std::lround(q))));
    s.exponent = b.exponent;
    s.period = (b.period + 4 * b.symbols_sent) & 255;
    s.timing = uniform(0, 65535);
    s.power = b.power;
    b.symbols_sent++;
    truth[channel].push_back(s.burst_start ? -1 : sector);
    truth_frequency[channel].push_back(b.frequency_hz);
    return s;
  };

  // Traffic: runs of one channel (replay) or single symbols of random channels
  Symbol pending;
  bool pending_valid = false;
  int run_channel = 0;
  int run_left = 0;
  const uint64_t total_symbols = 120000;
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
      bursts[c].active = false;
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
      disable_at = 0;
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
        truth[got.channel].pop_front();
        truth_frequency[got.channel].pop_front();
        const bool check = want.unwrap_step != kUnchecked;
        if (check) compared++;
        if (check && (got.bits != want.bits || got.diff_phase != want.diff_phase ||
            got.frequency != want.frequency || got.burst_start != want.burst_start ||
            got.period != want.period || got.timing != want.timing || got.power != want.power)) {
          char text[256];
          std::snprintf(text, sizeof text,
                        "ch %d mismatch: bits %d/%d phase %d/%d freq %d/%d bs %d/%d period %d/%d",
                        got.channel, got.bits, want.bits, got.diff_phase, want.diff_phase,
                        got.frequency, want.frequency, got.burst_start, want.burst_start,
                        got.period, want.period);
          fail(text);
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
        if (d.unwrap_step != 0) unwrap_events++;
        expected[pending.channel].push_back(d);
        accept_cycle[pending.channel].push_back(cycle);
        if (first_after_reset) std::printf("detector: symbol taken in the first cycle after reset\n");
      } else {
        truth[pending.channel].pop_back();
        truth_frequency[pending.channel].pop_back();
        bursts[pending.channel].active = false;
        dropped_disabled++;
      }
      last_channel = pending.channel;
      pending_valid = false;
    }
    last_accepted = in_fire;
    if (dut->i_rst_n) first_after_reset = false;

    // Disabled channel: the model state is cleared, as in the design
    for (int c = 0; c < kChannels; c++)
      if (!(enable & (1u << c))) model.clear_channel(c);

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
