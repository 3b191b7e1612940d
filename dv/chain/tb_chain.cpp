// Symbol-path chain testbench: boundary samples in, decisions compared with the model

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_lrx_chain_wrap.h"
#include "chain_reference.h"
#include "verilated.h"

namespace {

// Interface and latency figures of the Design specification
constexpr int kSpacing = 40;
constexpr int kMfLatency = 41;
constexpr int kBurstLatency = 7;
constexpr int kTimingLatency = 25;
constexpr int kTimingLatencyLargeStep = 53;
constexpr int kDetectorLatency = 50;
constexpr int kQuarterSymbol = 16384;
constexpr int kAcquire = 96;

// Testbench settings
constexpr int kResetCycles = 16;
// A frame sync input changes this many cycles after a boundary sample, so the
// burst detector takes the new value for that sample and the old one for the sample before
constexpr int kControlDelay = 20;
// Real-time symbols for the latency check: two symbols past the end of any replay
constexpr int kRealTimeMargin = 8;
constexpr uint64_t kDrainCycles = 200000;
constexpr uint64_t kSettleCycles = 4000;
constexpr int kMaxReports = 12;
constexpr double kTimingTolerance = 0.25;  // samples
constexpr int kHistory = 512;
constexpr size_t kReplayWaiting = 5;
constexpr int64_t kReplayStallRound = 400;  // periods

std::string plusarg(VerilatedContext& context, const std::string& name, const std::string& fallback) {
  const std::string match = context.commandArgsPlusMatch((name + "=").c_str());
  if (match.empty()) return fallback;
  return match.substr(name.size() + 2);
}

// Weights as the wrapper flattens weights_t: mask, shifted antenna, shift
lrx::Weights unpack_weights(unsigned value) {
  lrx::Weights weights;
  weights.mask = int(value >> 4 & 3);
  weights.shifted = int(value >> 3 & 1);
  weights.shift = int(value & 7);
  return weights;
}

std::string weights_text(const lrx::Weights& weights) {
  char text[32];
  std::snprintf(text, sizeof text, "mask %d shifted %c shift %d", weights.mask, weights.shifted ? 'B' : 'A',
                weights.shift);
  return text;
}

std::string lanes_text(const std::array<lrx::Lane, lrx::NUM_ANTENNAS>& lanes) {
  std::string text;
  for (int a = 0; a < lrx::NUM_ANTENNAS; a++) {
    char part[64];
    std::snprintf(part, sizeof part, "%s%c exp %d (%d, %d)", a ? ", " : "", 'A' + a, lanes[a].exponent, lanes[a].i,
                  lanes[a].q);
    text += part;
  }
  return text;
}

// Plan of a case

struct Burst {
  int id = 0;
  int channel = 0;
  double centre0 = 0;
  int count = 0;
  double es_n0 = 0;
  double offset_hz = 0;
  double delay = 0;
  int check_from = 0;
  int check_until = 0;
  std::vector<int> phases;
  // seen by the truth check
  std::vector<int> seen;
  std::vector<int> sector_error;
  std::vector<int> broken;
  double worst_timing = 0;
};

struct Event {
  int64_t period = 0;
  int channel = 0;
  std::string kind;
  int value = 0;
};

struct Expect {
  int channel = 0;
  int64_t low = 0, high = 0;
  int count = 0;
  std::string label;
};

struct Plan {
  std::map<std::string, long long> config;
  std::vector<Burst> bursts;
  std::vector<Event> events;
  std::vector<Expect> expects;

  long long get(const std::string& key) const {
    auto it = config.find(key);
    if (it == config.end()) {
      std::printf("FAIL: plan has no config %s\n", key.c_str());
      std::exit(1);
    }
    return it->second;
  }
};

bool read_plan(const std::string& path, Plan& plan) {
  std::ifstream input(path);
  if (!input) return false;
  std::string line;
  while (std::getline(input, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "config") {
      std::string key;
      long long value;
      fields >> key >> value;
      plan.config[key] = value;
    } else if (kind == "burst") {
      Burst b;
      fields >> b.id >> b.channel >> b.centre0 >> b.count >> b.es_n0 >> b.offset_hz >> b.delay >> b.check_from >>
          b.check_until;
      plan.bursts.push_back(b);
    } else if (kind == "phases") {
      int id;
      std::string digits;
      fields >> id >> digits;
      for (char c : digits) plan.bursts.at(id).phases.push_back(c - '0');
    } else if (kind == "event") {
      Event e;
      fields >> e.period >> e.channel >> e.kind;
      fields >> e.value;
      plan.events.push_back(e);
    } else if (kind == "expect") {
      Expect e;
      fields >> e.channel >> e.low >> e.high >> e.count;
      std::getline(fields, e.label);
      plan.expects.push_back(e);
    } else if (kind == "fade") {
      continue;
    } else {
      return false;
    }
  }
  return true;
}

// Boundary stimulus: periods x enabled channels x (i, q, exponent) of antennas A and B
constexpr int kSampleWords = 3 * lrx::NUM_ANTENNAS;

struct Stimulus {
  uint32_t periods = 0, enabled = 0, mask = 0;
  std::vector<int16_t> words;
  std::vector<int> channels;
};

bool read_stimulus(const std::string& path, Stimulus& stim) {
  std::ifstream input(path, std::ios::binary);
  char magic[4];
  if (!input.read(magic, 4) || std::memcmp(magic, "LRXC", 4)) return false;
  uint32_t header[4];
  if (!input.read(reinterpret_cast<char*>(header), sizeof header) || header[3] != kSampleWords) return false;
  stim.periods = header[0];
  stim.enabled = header[1];
  stim.mask = header[2];
  stim.words.resize(size_t(stim.periods) * stim.enabled * kSampleWords);
  if (!input.read(reinterpret_cast<char*>(stim.words.data()), stim.words.size() * sizeof(int16_t))) return false;
  for (int c = 0; c < lrx::NUM_CHANNELS; c++)
    if (stim.mask >> c & 1) stim.channels.push_back(c);
  return stim.channels.size() == stim.enabled;
}

// Ready pattern of the decision output
class Stalls {
 public:
  Stalls(uint64_t seed, int rate, int longest) : state_(seed * 0x9E3779B97F4A7C15ull + 1), rate_(rate), max_(longest) {}
  bool ready() {
    if (remaining_ > 0) {
      remaining_--;
      return false;
    }
    if (rate_ > 0 && int(next() % 10000) < rate_) {
      remaining_ = int(next() % uint64_t(max_));
      return false;
    }
    return true;
  }

 private:
  uint64_t next() {
    state_ ^= state_ << 13;
    state_ ^= state_ >> 7;
    state_ ^= state_ << 17;
    return state_;
  }
  uint64_t state_;
  int rate_, max_;
  int remaining_ = 0;
};

struct InFlight {
  int channel = 0;
  chain::ExpectedSymbol meta;
  uint64_t taken = 0;
};

class Testbench {
 public:
  Testbench(VerilatedContext& context, const std::string& name, Plan& plan, const Stimulus& stim)
      : context_(context), name_(name), plan_(plan), stim_(stim), reference_(burst_config(plan)),
        stalls_(uint64_t(plan.get("seed")), int(plan.get("stall_rate")), std::max(1, int(plan.get("stall_max")))) {
    top_ = std::make_unique<Vtb_lrx_chain_wrap>(&context_);
    latency_ = plan.get("latency") != 0;
    replay_stall_ = plan.config.count("replay_stall") ? int(plan.config.at("replay_stall")) : 0;
    verbose_ = plusarg(context, "verbose", "0") != "0";
    for (auto& row : input_cycle_) row.fill(-1);
    for (auto& row : input_period_) row.fill(-1);
    for (auto& row : mf_cycle_) row.fill(-1);
    for (auto& row : mf_period_) row.fill(-1);
  }

  int run();

 private:
  static lrx::BurstDetectConfig burst_config(const Plan& plan) {
    lrx::BurstDetectConfig config;
    config.ramp_delta = int(plan.get("ramp_delta"));
    config.squelch_open = int(plan.get("squelch_open"));
    config.squelch_close = int(plan.get("squelch_close"));
    config.squelch_hang = int(plan.get("squelch_hang"));
    config.bridge_time = int(plan.get("bridge_time"));
    config.noise_shift = int(plan.get("noise_shift"));
    const long long enable = plan.get("enable");
    config.antenna_enable = {uint16_t(enable & plan.get("antenna_enable_a")),
                             uint16_t(enable & plan.get("antenna_enable_b"))};
    return config;
  }

  void error(const char* kind, const char* format, ...) {
    int& count = errors_[kind];
    count++;
    if (count > kMaxReports) return;
    char text[512];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("  mismatch [%s] cycle %" PRIu64 ": %s\n", kind, now_, text);
  }

  void tick();
  void monitor();
  void collect();
  void apply_reset(int cycles);
  void drive(uint32_t period_index, int slot);
  void check_truth(int channel, const lrx::Decision& got, int64_t base);
  int64_t unwrap(int channel, int period) const {
    const int64_t newest = newest_[channel];
    return newest - ((newest - period) & 255);
  }
  int finish();

  VerilatedContext& context_;
  std::string name_;
  Plan& plan_;
  const Stimulus& stim_;
  std::unique_ptr<Vtb_lrx_chain_wrap> top_;
  chain::ChainReference reference_;
  Stalls stalls_;
  bool latency_ = false;
  bool verbose_ = false;
  uint64_t now_ = 0;
  bool in_reset_ = false;

  // reference output not consumed yet
  size_t mf_used_ = 0, bursts_used_ = 0, symbols_used_ = 0, decisions_used_ = 0;
  std::deque<std::pair<lrx::MfSample, uint64_t>> expected_mf_;
  std::deque<lrx::BurstStart> expected_bursts_;
  std::array<std::deque<chain::ExpectedSymbol>, lrx::NUM_CHANNELS> expected_symbols_;
  std::array<std::deque<lrx::Decision>, lrx::NUM_CHANNELS> expected_decisions_;
  std::deque<InFlight> in_detector_;

  // time line
  std::array<std::array<int64_t, kHistory>, lrx::NUM_CHANNELS> input_cycle_{}, input_period_{};
  std::array<std::array<int64_t, kHistory>, lrx::NUM_CHANNELS> mf_cycle_{}, mf_period_{};
  std::array<int64_t, lrx::NUM_CHANNELS> newest_{};
  struct Control {
    enum Kind { FRAME_OPEN, RELEASE, NOISE_SHIFT, STALL, ANTENNA } kind;
    int channel;
    int value;
  };
  std::multimap<uint64_t, Control> control_;
  uint16_t frame_open_ = 0;
  std::array<uint16_t, lrx::NUM_ANTENNAS> antenna_fields_{};  // ANT_ENABLE fields as the reference has them
  std::array<uint16_t, lrx::NUM_ANTENNAS> rtl_antenna_fields_{};
  uint64_t stall_until_ = 0;
  int replay_stall_ = 0;
  int64_t replay_stall_period_ = -(int64_t(1) << 40);
  std::pair<int, int64_t> replay_stall_at_{-1, -1};
  int replay_stalls_ = 0;

  // handshake state
  bool symbol_was_valid_ = false, symbol_taken_ = false;
  uint64_t symbol_since_ = 0;
  bool decision_was_valid_ = false, decision_taken_ = false;
  uint64_t decision_since_ = 0;

  // results
  std::map<std::string, int> errors_;
  uint64_t mf_seen_ = 0, bursts_seen_ = 0, symbols_seen_ = 0, decisions_seen_ = 0;
  uint64_t dropped_at_reset_ = 0;
  std::vector<std::pair<int, int64_t>> rtl_bursts_;
  std::array<int64_t, lrx::NUM_CHANNELS> last_decision_key_{};
  int latency_checked_ = 0, latency_worst_ = 0, latency_worst_large_ = 0, timing_worst_ = 0, large_steps_ = 0;
  std::vector<std::string> last_symbol_latency_;
  uint64_t stall_cycles_ = 0, held_cycles_ = 0, overlapped_ = 0;
  int replaying_most_ = 0;
  std::array<uint64_t, 4> weights_seen_{};
};

void Testbench::tick() {
  // frame sync inputs due in this cycle
  top_->i_release_valid = 0;
  for (auto it = control_.begin(); it != control_.end() && it->first <= now_;) {
    const Control& control = it->second;
    if (control.kind == Control::RELEASE) {
      top_->i_release_valid = 1;
      top_->i_release_channel = control.channel;
    } else if (control.kind == Control::NOISE_SHIFT) {
      top_->i_noise_shift = control.value;
    } else if (control.kind == Control::STALL) {
      stall_until_ = std::max(stall_until_, now_ + uint64_t(control.value));
    } else if (control.kind == Control::ANTENNA) {
      for (int a = 0; a < lrx::NUM_ANTENNAS; a++) {
        const uint16_t bit = uint16_t(1u << control.channel);
        rtl_antenna_fields_[a] = control.value >> a & 1 ? rtl_antenna_fields_[a] | bit : rtl_antenna_fields_[a] & ~bit;
      }
    } else if (control.value) {
      frame_open_ = uint16_t(frame_open_ | (1u << control.channel));
    } else {
      frame_open_ = uint16_t(frame_open_ & ~(1u << control.channel));
    }
    it = control_.erase(it);
  }
  top_->i_frame_open = frame_open_;
  top_->i_antenna_enable_a = rtl_antenna_fields_[0];
  top_->i_antenna_enable_b = rtl_antenna_fields_[1];
  top_->i_decision_ready = stalls_.ready() && now_ >= stall_until_;
  if (!in_reset_) stall_cycles_ += !top_->i_decision_ready;
  top_->i_clk = 0;
  top_->eval();
  if (!in_reset_) monitor();
  top_->i_clk = 1;
  top_->eval();
  now_++;
}

// Reference output of the latest sample into the queues
void Testbench::collect() {
  for (; mf_used_ < reference_.mf.size(); mf_used_++) expected_mf_.push_back({reference_.mf[mf_used_], now_});
  for (; bursts_used_ < reference_.bursts.size(); bursts_used_++) {
    const lrx::BurstStart& start = reference_.bursts[bursts_used_];
    expected_bursts_.push_back(start);
    // the first burst start of a round schedules a stall that holds every replay of the round
    const int64_t period = newest_[start.channel];
    if (replay_stall_ > 0 && period > replay_stall_period_ + kReplayStallRound) {
      replay_stall_period_ = period;
      replay_stall_at_ = {start.channel, period + kAcquire - 1};
    }
  }
  for (; symbols_used_ < reference_.symbols.size(); symbols_used_++) {
    const auto& s = reference_.symbols[symbols_used_];
    expected_symbols_[s.symbol.channel].push_back(s);
  }
  for (; decisions_used_ < reference_.decisions.size(); decisions_used_++) {
    const auto& d = reference_.decisions[decisions_used_];
    expected_decisions_[d.channel].push_back(d);
  }
}

void Testbench::monitor() {
  // matched filter
  if (top_->o_mf_valid) {
    mf_seen_++;
    const int channel = top_->o_mf_channel;
    if (expected_mf_.empty()) {
      error("mf", "unexpected output channel %d", channel);
    } else {
      const auto [want, input] = expected_mf_.front();
      expected_mf_.pop_front();
      std::array<lrx::Lane, lrx::NUM_ANTENNAS> got{};
      bool same = channel == want.channel && top_->o_mf_period == want.period;
      for (int a = 0; a < lrx::NUM_ANTENNAS; a++) {
        got[a].exponent = top_->o_mf_exponent[a];
        got[a].i = int16_t(top_->o_mf_i[a]);
        got[a].q = int16_t(top_->o_mf_q[a]);
        same = same && got[a].exponent == want.lane[a].exponent && got[a].i == want.lane[a].i &&
               got[a].q == want.lane[a].q;
      }
      if (!same)
        error("mf", "got ch %d period %d %s, model ch %d period %d %s", channel, top_->o_mf_period,
              lanes_text(got).c_str(), want.channel, want.period, lanes_text(want.lane).c_str());
      if (now_ != input + kMfLatency)
        error("mf latency", "output %" PRIu64 " cycles after its input, specified %d", now_ - input, kMfLatency);
      const int64_t period = unwrap(channel, top_->o_mf_period);
      mf_cycle_[channel][period % kHistory] = int64_t(now_);
      mf_period_[channel][period % kHistory] = period;
    }
  }

  // burst starts
  if (top_->o_burst_valid) {
    bursts_seen_++;
    const int channel = top_->o_burst_channel;
    const int64_t period = unwrap(channel, top_->o_burst_period);
    rtl_bursts_.push_back({channel, period});
    const lrx::Weights weights = unpack_weights(top_->o_burst_weights);
    weights_seen_[weights.mask]++;
    if (verbose_)
      std::printf("  burst start ch %d period %lld %s\n", channel, (long long)period, weights_text(weights).c_str());
    if (expected_bursts_.empty()) {
      error("burst", "unexpected burst start ch %d period %d %s", channel, top_->o_burst_period,
            weights_text(weights).c_str());
    } else {
      const lrx::BurstStart want = expected_bursts_.front();
      expected_bursts_.pop_front();
      if (channel != want.channel || top_->o_burst_period != want.period || weights != want.weights)
        error("burst", "got ch %d period %d %s, model ch %d period %d %s", channel, top_->o_burst_period,
              weights_text(weights).c_str(), want.channel, want.period, weights_text(want.weights).c_str());
    }
    const int64_t seen = mf_period_[channel][period % kHistory] == period ? mf_cycle_[channel][period % kHistory] : -1;
    if (seen < 0 || int64_t(now_) != seen + kBurstLatency)
      error("burst latency", "burst start ch %d period %d %lld cycles after its sample, specified %d", channel,
            top_->o_burst_period, seen < 0 ? -1ll : (long long)(int64_t(now_) - seen), kBurstLatency);
  }

  // symbols into the detector
  const bool symbol_valid = top_->o_symbol_valid;
  if (symbol_valid && !top_->o_symbol_ready) held_cycles_++;
  if (symbol_valid && (!symbol_was_valid_ || symbol_taken_)) symbol_since_ = now_;
  symbol_was_valid_ = symbol_valid;
  symbol_taken_ = symbol_valid && top_->o_symbol_ready;
  if (symbol_taken_) {
    symbols_seen_++;
    const int channel = top_->o_symbol_channel;
    // a channel with a replay running has a run of symbols waiting
    int replaying = 0;
    for (int c = 0; c < lrx::NUM_CHANNELS; c++) replaying += c != channel && expected_symbols_[c].size() >= kReplayWaiting;
    replaying_most_ = std::max(replaying_most_, replaying + int(expected_symbols_[channel].size() >= kReplayWaiting));
    if (replaying && expected_symbols_[channel].size() <= 2) overlapped_++;
    lrx::Symbol got;
    got.channel = channel;
    got.burst_start = top_->o_symbol_burst_start;
    got.period = top_->o_symbol_period;
    for (int a = 0; a < lrx::NUM_ANTENNAS; a++) {
      got.lane[a].exponent = top_->o_symbol_exponent[a];
      got.lane[a].i = int16_t(top_->o_symbol_i[a]);
      got.lane[a].q = int16_t(top_->o_symbol_q[a]);
      got.power[a] = top_->o_symbol_power[a];
    }
    got.timing = top_->o_symbol_timing;
    got.weights = unpack_weights(top_->o_symbol_weights);
    InFlight flight;
    flight.channel = channel;
    flight.taken = now_;
    if (expected_symbols_[channel].empty()) {
      error("symbol", "unexpected symbol ch %d period %d", channel, got.period);
      flight.meta.symbol = got;
      flight.meta.base = unwrap(channel, got.period);
      flight.meta.start = -1;
    } else {
      flight.meta = expected_symbols_[channel].front();
      expected_symbols_[channel].pop_front();
      const lrx::Symbol& want = flight.meta.symbol;
      bool same = got.burst_start == want.burst_start && got.period == want.period && got.timing == want.timing &&
                  got.power == want.power && got.weights == want.weights;
      for (int a = 0; a < lrx::NUM_ANTENNAS; a++)
        same = same && got.lane[a].exponent == want.lane[a].exponent && got.lane[a].i == want.lane[a].i &&
               got.lane[a].q == want.lane[a].q;
      if (!same)
        error("symbol", "ch %d got start %d period %d %s timing %d power %d %d %s, model start %d period %d %s "
              "timing %d power %d %d %s", channel, got.burst_start, got.period, lanes_text(got.lane).c_str(),
              got.timing, got.power[0], got.power[1], weights_text(got.weights).c_str(), want.burst_start,
              want.period, lanes_text(want.lane).c_str(), want.timing, want.power[0], want.power[1],
              weights_text(want.weights).c_str());
      // timing unit latency of a real-time symbol
      const int64_t last = flight.meta.base + 2;
      if (latency_ && flight.meta.start >= 0 && last >= flight.meta.start + kAcquire + kRealTimeMargin &&
          mf_period_[channel][last % kHistory] == last) {
        const int64_t taken = int64_t(symbol_since_) - mf_cycle_[channel][last % kHistory];
        const int bound = std::abs(flight.meta.step) < kQuarterSymbol ? kTimingLatency : kTimingLatencyLargeStep;
        timing_worst_ = std::max(timing_worst_, int(taken));
        if (taken > bound)
          error("timing latency", "ch %d symbol at period %d valid %lld cycles after its last sample, bound %d",
                channel, got.period, (long long)taken, bound);
      }
    }
    in_detector_.push_back(flight);
  }

  // decisions
  const bool decision_valid = top_->o_decision_valid;
  if (decision_valid && (!decision_was_valid_ || decision_taken_)) decision_since_ = now_;
  decision_was_valid_ = decision_valid;
  decision_taken_ = decision_valid && top_->i_decision_ready;
  if (decision_taken_) {
    decisions_seen_++;
    const int channel = top_->o_decision_channel;
    lrx::Decision got;
    got.channel = channel;
    got.burst_start = top_->o_decision_burst_start;
    got.period = top_->o_decision_period;
    got.bits = top_->o_decision_bits;
    got.diff_phase = int16_t(top_->o_decision_diff_phase);
    got.frequency = int16_t(top_->o_decision_frequency);
    got.timing = top_->o_decision_timing;
    for (int a = 0; a < lrx::NUM_ANTENNAS; a++) got.power[a] = top_->o_decision_power[a];
    got.weights = unpack_weights(top_->o_decision_weights);

    InFlight flight;
    if (in_detector_.empty()) {
      error("decision", "decision ch %d with no symbol taken before it", channel);
    } else {
      flight = in_detector_.front();
      in_detector_.pop_front();
      if (flight.channel != channel) error("decision", "decision ch %d for a symbol of ch %d", channel, flight.channel);
    }

    if (expected_decisions_[channel].empty()) {
      error("decision", "unexpected decision ch %d period %d", channel, got.period);
    } else {
      const lrx::Decision want = expected_decisions_[channel].front();
      expected_decisions_[channel].pop_front();
      if (got.burst_start != want.burst_start || got.period != want.period || got.bits != want.bits ||
          got.diff_phase != want.diff_phase || got.frequency != want.frequency || got.timing != want.timing ||
          got.power != want.power || got.weights != want.weights)
        error("decision", "ch %d got start %d period %d bits %d phase %d freq %d timing %d power %d %d %s, model "
              "start %d period %d bits %d phase %d freq %d timing %d power %d %d %s", channel, got.burst_start,
              got.period, got.bits, got.diff_phase, got.frequency, got.timing, got.power[0], got.power[1],
              weights_text(got.weights).c_str(), want.burst_start, want.period, want.bits, want.diff_phase,
              want.frequency, want.timing, want.power[0], want.power[1], weights_text(want.weights).c_str());
    }

    // detector and end-to-end latency
    if (latency_ && flight.meta.start >= 0) {
      const int64_t detector = int64_t(decision_since_) - int64_t(flight.taken);
      if (detector != kDetectorLatency)
        error("detector latency", "ch %d decision %lld cycles after its symbol, specified %d", channel,
              (long long)detector, kDetectorLatency);
      const int64_t last = flight.meta.base + 2;
      if (last >= flight.meta.start + kAcquire + kRealTimeMargin && input_period_[channel][last % kHistory] == last) {
        const int64_t total = int64_t(decision_since_) - input_cycle_[channel][last % kHistory];
        const bool large = std::abs(flight.meta.step) >= kQuarterSymbol;
        const int bound = kMfLatency + (large ? kTimingLatencyLargeStep : kTimingLatency) + kDetectorLatency;
        large_steps_ += large;
        latency_checked_++;
        int& worst = large ? latency_worst_large_ : latency_worst_;
        worst = std::max(worst, int(total));
        if (total > bound)
          error("latency", "ch %d symbol at period %d: decision %lld cycles after its last support sample, bound %d",
                channel, got.period, (long long)total, bound);
        // the frame's last symbol
        const double position = double(flight.meta.base) + (got.timing & 0x3FFF) / 16384.0;
        for (const Burst& b : plan_.bursts) {
          const double last_centre = b.centre0 + 4.0 * (b.count - 1);
          if (b.channel == channel && std::fabs(position - last_centre) < 1.0) {
            char text[160];
            std::snprintf(text, sizeof text, "frame %d delay %.4f: last symbol at period %lld + %.3f, %lld cycles",
                          b.id, b.delay, (long long)flight.meta.base, (got.timing & 0x3FFF) / 16384.0,
                          (long long)total);
            last_symbol_latency_.push_back(text);
          }
        }
      }
    }

    check_truth(channel, got, flight.meta.base);
  }
}

// The decision against the transmitted differential phase of the frame it falls in
void Testbench::check_truth(int channel, const lrx::Decision& got, int64_t base) {
  const double position = double(base) + (got.timing & 0x3FFF) / 16384.0;
  if (verbose_)
    std::printf("  decision ch %d at %.3f start %d phase %d freq %d bits %d\n", channel, position, got.burst_start,
                got.diff_phase, got.frequency, got.bits);
  int64_t key = -1;
  for (Burst& b : plan_.bursts) {
    if (b.channel != channel) continue;
    const int k = int(std::lround((position - b.centre0) / 4.0));
    if (k < 0 || k >= b.count) continue;
    const double offset = position - (b.centre0 + 4.0 * k);
    if (std::fabs(offset) > 1.0) continue;
    key = int64_t(b.id) * 100000 + k;
    if (k < b.check_from || k >= b.check_until) break;
    if (b.seen.empty()) {
      b.seen.assign(b.count, 0);
      b.sector_error.assign(b.count, -1);
      b.broken.assign(b.count, 0);
    }
    b.seen[k]++;
    b.worst_timing = std::max(b.worst_timing, std::fabs(offset));
    const int want = (b.phases[k] - b.phases[k - 1] + 8) % 8;
    const int sector = ((got.diff_phase - got.frequency + 4096) & 0xFFFF) >> 13;
    b.sector_error[k] = (sector - want + 8) % 8;
    if (got.burst_start || last_decision_key_[channel] != key - 1) b.broken[k] = 1;
    break;
  }
  last_decision_key_[channel] = key;
}

void Testbench::apply_reset(int cycles) {
  // whatever is still inside the chain is lost
  dropped_at_reset_ += expected_mf_.size() + expected_bursts_.size();
  expected_mf_.clear();
  expected_bursts_.clear();
  for (int c = 0; c < lrx::NUM_CHANNELS; c++) {
    dropped_at_reset_ += expected_decisions_[c].size();
    expected_symbols_[c].clear();
    expected_decisions_[c].clear();
    last_decision_key_[c] = -1;
  }
  in_detector_.clear();
  symbol_was_valid_ = decision_was_valid_ = false;
  symbol_taken_ = decision_taken_ = false;
  top_->i_cf_valid = 0;
  top_->i_rst_n = 0;
  in_reset_ = true;
  for (int k = 0; k < cycles; k++) tick();
  top_->i_rst_n = 1;
  in_reset_ = false;
  reference_.reset();
}

void Testbench::drive(uint32_t period_index, int slot) {
  const int channel = stim_.channels[slot];
  const int16_t* word = &stim_.words[(size_t(period_index) * stim_.enabled + slot) * kSampleWords];
  lrx::CfSample sample;
  sample.channel = channel;
  sample.period = int(period_index & 255);
  for (int a = 0; a < lrx::NUM_ANTENNAS; a++) {
    sample.lane[a].i = word[3 * a];
    sample.lane[a].q = word[3 * a + 1];
    sample.lane[a].exponent = word[3 * a + 2];
  }
  newest_[channel] = period_index;
  input_cycle_[channel][period_index % kHistory] = int64_t(now_);
  input_period_[channel][period_index % kHistory] = period_index;

  if (replay_stall_at_.first == channel && replay_stall_at_.second == int64_t(period_index)) {
    stall_until_ = std::max(stall_until_, now_ + uint64_t(replay_stall_));
    replay_stalls_++;
  }

  top_->i_cf_valid = 1;
  top_->i_cf_channel = channel;
  top_->i_cf_period = sample.period;
  for (int a = 0; a < lrx::NUM_ANTENNAS; a++) {
    top_->i_cf_exponent[a] = sample.lane[a].exponent;
    top_->i_cf_i[a] = sample.lane[a].i & 0xFFF;
    top_->i_cf_q[a] = sample.lane[a].q & 0xFFF;
  }
  reference_.push(sample, period_index);
  collect();
  tick();
  top_->i_cf_valid = 0;
}

int Testbench::run() {
  top_->i_enable = stim_.mask;
  antenna_fields_ = {uint16_t(plan_.get("antenna_enable_a")), uint16_t(plan_.get("antenna_enable_b"))};
  rtl_antenna_fields_ = antenna_fields_;
  top_->i_ramp_delta = plan_.get("ramp_delta");
  top_->i_squelch_open = plan_.get("squelch_open");
  top_->i_squelch_close = plan_.get("squelch_close");
  top_->i_squelch_hang = plan_.get("squelch_hang");
  top_->i_bridge_time = plan_.get("bridge_time");
  top_->i_noise_shift = plan_.get("noise_shift");
  top_->i_cf_valid = 0;
  top_->i_frame_open = 0;
  top_->i_release_valid = 0;
  top_->i_decision_ready = 1;
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  in_reset_ = true;
  for (int k = 0; k < kResetCycles; k++) tick();
  top_->i_rst_n = 1;
  in_reset_ = false;
  last_decision_key_.fill(-1);

  std::multimap<std::pair<int64_t, int>, const Event*> events;
  for (const Event& e : plan_.events) events.insert({{e.period, e.channel}, &e});

  const uint64_t limit =
      uint64_t(stim_.periods) * stim_.enabled * kSpacing + 64 * kResetCycles + kDrainCycles + kSettleCycles;
  uint64_t next_input = now_;
  for (uint32_t period = 0; period < stim_.periods; period++) {
    for (int slot = 0; slot < int(stim_.enabled); slot++) {
      const int channel = stim_.channels[slot];
      while (now_ < next_input) tick();
      auto range = events.equal_range({int64_t(period), channel});
      for (auto it = range.first; it != range.second; ++it) {
        if (it->second->kind == "reset") {
          std::printf("  reset for %d cycles at period %u, cycle %" PRIu64 "\n", it->second->value, period, now_);
          apply_reset(it->second->value);
        }
      }
      for (auto it = range.first; it != range.second; ++it) {
        const Event& e = *it->second;
        if (e.kind == "frame_open") {
          reference_.set_frame_open(channel, e.value != 0);
          control_.insert({now_ + kControlDelay, {Control::FRAME_OPEN, channel, e.value != 0}});
        } else if (e.kind == "release") {
          reference_.release(channel);
          control_.insert({now_ + kControlDelay, {Control::RELEASE, channel, 0}});
        } else if (e.kind == "stall") {
          control_.insert({now_ + kControlDelay, {Control::STALL, channel, e.value}});
        } else if (e.kind == "noise_shift") {
          reference_.set_noise_shift(e.value);
          control_.insert({now_ + kControlDelay, {Control::NOISE_SHIFT, channel, e.value}});
        } else if (e.kind == "antenna") {
          // bit a of the value: antenna a enabled on this channel from this sample on
          std::array<uint16_t, lrx::NUM_ANTENNAS> effective{};
          for (int a = 0; a < lrx::NUM_ANTENNAS; a++) {
            const uint16_t bit = uint16_t(1u << channel);
            antenna_fields_[a] = e.value >> a & 1 ? antenna_fields_[a] | bit : antenna_fields_[a] & ~bit;
            effective[a] = uint16_t(antenna_fields_[a] & stim_.mask);
          }
          reference_.set_antenna_enable(effective);
          control_.insert({now_ + kControlDelay, {Control::ANTENNA, channel, e.value}});
        } else if (e.kind != "reset") {
          std::printf("FAIL: unknown event %s\n", e.kind.c_str());
          return 1;
        }
      }
      next_input = now_ + kSpacing;
      drive(period, slot);
    }
  }

  // drain
  auto pending = [&]() {
    size_t count = expected_mf_.size() + expected_bursts_.size() + in_detector_.size();
    for (int c = 0; c < lrx::NUM_CHANNELS; c++) count += expected_symbols_[c].size() + expected_decisions_[c].size();
    return count;
  };
  while (pending() && now_ < limit) tick();
  for (uint64_t k = 0; k < kSettleCycles && now_ < limit; k++) tick();
  if (now_ >= limit) error("watchdog", "cycle limit %" PRIu64 " reached with %zu items outstanding", limit, pending());
  for (int c = 0; c < lrx::NUM_CHANNELS; c++) {
    if (!expected_symbols_[c].empty())
      error("symbol", "ch %d: %zu model symbols never came, first period %d", c, expected_symbols_[c].size(),
            expected_symbols_[c].front().symbol.period);
    if (!expected_decisions_[c].empty())
      error("decision", "ch %d: %zu model decisions never came, first period %d", c, expected_decisions_[c].size(),
            expected_decisions_[c].front().period);
  }
  if (!expected_mf_.empty()) error("mf", "%zu model samples never came", expected_mf_.size());
  if (!expected_bursts_.empty()) error("burst", "%zu model burst starts never came", expected_bursts_.size());
  top_->final();
  return finish();
}

int Testbench::finish() {
  std::printf("%s: %" PRIu64 " cycles, %u periods of %u channels, %" PRIu64 " matched filter samples, %" PRIu64
              " burst starts, %" PRIu64 " symbols, %" PRIu64 " decisions compared\n",
              name_.c_str(), now_, stim_.periods, stim_.enabled, mf_seen_, bursts_seen_, symbols_seen_,
              decisions_seen_);
  std::printf("  decision ready low in %" PRIu64 " cycles (%d replay stalls), symbols held by the detector in %" PRIu64
              " cycles, up to %d channels replaying at once, %" PRIu64
              " real-time symbols taken while another channel was replaying\n",
              stall_cycles_, replay_stalls_, held_cycles_, replaying_most_, overlapped_);
  const long long want_replaying = plan_.config.count("min_replaying") ? plan_.config.at("min_replaying") : 0;
  if (replaying_most_ < want_replaying)
    error("stimulus", "at most %d channels replayed at once, the case needs %lld", replaying_most_, want_replaying);
  if (want_replaying > 0 && overlapped_ == 0)
    error("stimulus", "no real-time symbol was taken while another channel replayed");
  if (dropped_at_reset_) std::printf("  %" PRIu64 " model items were in flight at a reset\n", dropped_at_reset_);
  std::printf("  burst starts with antenna A alone %" PRIu64 ", B alone %" PRIu64 ", both %" PRIu64 "\n",
              weights_seen_[1], weights_seen_[2], weights_seen_[3]);

  // burst start windows
  for (const Expect& e : plan_.expects) {
    int count = 0;
    for (const auto& [channel, period] : rtl_bursts_)
      if (channel == e.channel && period >= e.low && period <= e.high) count++;
    std::printf("  burst starts ch %d periods %lld..%lld:%s: %d, expected %d\n", e.channel, (long long)e.low,
                (long long)e.high, e.label.c_str(), count, e.count);
    if (count != e.count)
      error("burst window", "ch %d periods %lld..%lld:%s: %d burst starts, expected %d", e.channel,
            (long long)e.low, (long long)e.high, e.label.c_str(), count, e.count);
  }

  // frames against their transmitted phases
  int frames_checked = 0;
  long symbols_checked = 0;
  for (const Burst& b : plan_.bursts) {
    if (b.check_until <= b.check_from) continue;
    frames_checked++;
    if (b.seen.empty()) {
      error("truth", "frame %d on ch %d (centre %.2f) gave no decision in symbols %d..%d", b.id, b.channel,
            b.centre0, b.check_from, b.check_until - 1);
      continue;
    }
    std::array<int, 8> histogram{};
    for (int k = b.check_from; k < b.check_until; k++)
      if (b.seen[k] == 1 && b.sector_error[k] >= 0) histogram[b.sector_error[k]]++;
    const int offset = int(std::max_element(histogram.begin(), histogram.end()) - histogram.begin());
    int missing = 0, repeated = 0, wrong = 0, broken = 0;
    for (int k = b.check_from; k < b.check_until; k++) {
      missing += b.seen[k] == 0;
      repeated += b.seen[k] > 1;
      broken += b.broken[k];
      wrong += b.seen[k] == 1 && b.sector_error[k] != offset;
      symbols_checked++;
    }
    std::printf("  frame %d ch %d %.0f Hz %.0f dB delay %.3f: %d symbols, sector offset %d, %d wrong, %d missing, "
                "%d repeated, %d without their predecessor, timing error up to %.3f samples\n",
                b.id, b.channel, b.offset_hz, b.es_n0, b.delay, b.check_until - b.check_from, offset, wrong, missing,
                repeated, broken, b.worst_timing);
    if (wrong || missing || repeated || broken || b.worst_timing > kTimingTolerance)
      error("truth", "frame %d on ch %d: %d wrong, %d missing, %d repeated, %d without predecessor, timing %.3f",
            b.id, b.channel, wrong, missing, repeated, broken, b.worst_timing);
  }
  std::printf("  %d frames, %ld symbols checked against the transmitted phases\n", frames_checked, symbols_checked);

  if (latency_) {
    for (const std::string& line : last_symbol_latency_) std::printf("  %s\n", line.c_str());
    std::printf("  latency of %d real-time decisions: worst %d cycles (bound %d), after %d timing steps of a quarter "
                "symbol or more worst %d cycles (bound %d), timing unit worst %d cycles\n",
                latency_checked_, latency_worst_, kMfLatency + kTimingLatency + kDetectorLatency, large_steps_,
                latency_worst_large_, kMfLatency + kTimingLatencyLargeStep + kDetectorLatency, timing_worst_);
    if (latency_checked_ == 0) error("latency", "no real-time decision was measured");
    if (last_symbol_latency_.size() != plan_.bursts.size())
      error("latency", "%zu of %zu last symbols measured", last_symbol_latency_.size(), plan_.bursts.size());
  }

  if (context_.gotError()) error("assertion", "an assertion or $error fired");
  if (errors_.empty()) {
    std::printf("PASS\n");
    return 0;
  }
  std::string summary;
  for (const auto& [kind, count] : errors_) summary += " " + kind + "=" + std::to_string(count);
  std::printf("FAIL: %s:%s\n", name_.c_str(), summary.c_str());
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  const std::string folder = plusarg(*context, "case", "");
  if (folder.empty()) {
    std::printf("FAIL: no +case=<folder>\n");
    return 1;
  }
  Plan plan;
  Stimulus stim;
  if (!read_plan(folder + "/plan.txt", plan)) {
    std::printf("FAIL: cannot read %s/plan.txt\n", folder.c_str());
    return 1;
  }
  if (!read_stimulus(folder + "/stim.bin", stim)) {
    std::printf("FAIL: cannot read %s/stim.bin\n", folder.c_str());
    return 1;
  }
  std::string name = folder;
  while (!name.empty() && name.back() == '/') name.pop_back();
  name = name.substr(name.find_last_of('/') + 1);
  Testbench bench(*context, name, plan, stim);
  const int status = bench.run();
#if VM_COVERAGE
  // A chain test runs several cases into one data file, so each case writes
  // its own file beside it
  std::string data = context->coverageFilename();
  if (data.size() > 4 && data.compare(data.size() - 4, 4, ".dat") == 0) data.resize(data.size() - 4);
  context->coveragep()->write((data + "_" + name + ".dat").c_str());
#endif
  return status;
}
