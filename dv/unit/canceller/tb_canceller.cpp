// Canceller testbench: lrx_canceller against the bit-true model, cycle by cycle
#include <verilated.h>

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vlrx_canceller.h"
#include "canceller_stimulus.h"
#include "lrx_model.h"
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

namespace canceller {
namespace {

constexpr int kSpacing = 40;
constexpr int kVictimSpacing = 640;
constexpr int kSaturationLatency = 40;  // after the output left
constexpr int kReferenceWindow = 200;
constexpr int kRiseWarmup = 64;
constexpr int kRingAge = 64;
constexpr uint64_t kWatchdog = 40000000;

int failures = 0;
int messages = 20;

void fail(const std::string& message) {
  if (failures < messages) std::printf("FAIL: %s\n", message.c_str());
  failures++;
}

std::string lanes_text(const Lanes& lanes) {
  char text[96];
  std::snprintf(text, sizeof text, "A e%d (%d,%d) B e%d (%d,%d)", lanes[0].exponent, lanes[0].i, lanes[0].q,
                lanes[1].exponent, lanes[1].i, lanes[1].q);
  return text;
}

bool same_lane(const lrx::Lane& a, const lrx::Lane& b) {
  return a.exponent == b.exponent && a.i == b.i && a.q == b.q;
}

int round_half(int value) { return (value + 1) >> 1; }

// Bit fields of a packed port, least significant field first
template <size_t N>
struct Bits {
  std::array<uint32_t, N> word{};
  int position = 0;
  void put(int64_t value, int width) {
    for (int b = 0; b < width; b++, position++)
      if ((uint64_t)value >> b & 1) word[(size_t)position / 32] |= 1u << (position % 32);
  }
};

template <typename Words>
int64_t field(const Words& words, int low, int width, bool is_signed) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++)
    if (words[(size_t)(low + b) / 32] >> ((low + b) % 32) & 1) value |= 1ull << b;
  if (is_signed && (value >> (width - 1) & 1)) return (int64_t)value - (1ll << width);
  return (int64_t)value;
}

// Counts of one case
struct Counts {
  int64_t samples = 0;
  int64_t victim_outputs = 0;
  int64_t cancelled = 0;
  std::array<int64_t, kAntennas> lane_cancelled{};
  int64_t replayed = 0;
  int64_t slow_rise = 0;
  std::array<int64_t, 4> clears{};  // enable, retune, source burst start, inactive pairing
  int64_t saturations = 0;
  int64_t saturation_events = 0;
  int64_t exact = 0;          // outputs checked equal to the delayed input
  int64_t zero_tap = 0;       // outputs checked right after a clear or without leakage
  int64_t zero_lane = 0;      // cancelled lanes of a source lane that is zero
  int64_t zero_tap_large = 0; // of those after a clear, delayed samples above half scale
  int64_t wire = 0;           // samples checked to pass unchanged
  int64_t references = 0;
  int64_t usable_checks = 0;
  int64_t full_windows = 0;   // computes with 12 usable symbols
  int64_t tokens = 0;
  int64_t replay_tokens = 0;
  int64_t slips = 0;
  int64_t stuffs = 0;
  int64_t victim_exponent_changes = 0;
  int64_t symbol_exponent_changes = 0;
  int64_t passed_full_scale = 0;  // blocks at exponent 7 with usable symbols, passed
  int64_t warmup_rises = 0;       // rises on the first sample after the warm-up
  int64_t warmup_ends = 0;        // computes on the first sample after the warm-up
  int64_t aged_rings = 0;         // rings whose written slots the ring age dropped
  int64_t aged_matches = 0;       // active computes that a dropped entry would have served
  int64_t inactive_starts = 0;    // burst starts of a source while a victim's pairing is inactive
  int64_t held_tokens = 0;        // tokens held over a disable of their channel
  std::array<int64_t, kChannels> channel_cancelled{};
};

struct Pending {
  uint64_t desired = 0;
  const Token* token = nullptr;
  bool held = false;
};

struct RingSlot {
  bool written = false;
  bool aged = false;  // dropped by the ring age, contents kept to count what it would have served
  int nominal = 0;
  int ready = 0;
  bool replay = false;
  bool squelch = false;
};

// Output of one victim period as the specification fixes it, lane by lane
struct SpecOutput {
  int64_t period = 0;
  std::array<bool, kAntennas> exact{};   // equal to the delayed sample
  std::array<bool, kAntennas> halved{};  // rs(x, 1) at exponent + 1
  std::array<bool, kAntennas> raised{};  // exponent + 1 only
  Lanes delayed{};
  bool checked_exact = false;  // counted as an exact output of the case
};

class Bench {
 public:
  // Settings as the register block drives them
  uint16_t enable = 0;
  uint16_t cancel_enable = 0;
  std::array<int, kChannels> source{};
  int step_fast = 5;
  int step_slow = 10;
  std::array<uint32_t, kChannels> increment{};

  std::array<Stream, kChannels> streams;
  std::array<Signal, kChannels> signals;
  std::function<void(Bench&, int64_t, int)> hook;  // before each sample, and with channel -1 at a period start
  std::function<bool(int, int64_t)> exact_output;  // outputs the case knows to be the delayed input
  std::function<uint16_t(int64_t)> acquiring_at;
  std::function<uint16_t(int64_t)> frame_at;
  bool short_periods = false;  // 40-cycle spacing only, allowed without victims
  // Victim lanes whose source lane is zero, so their leakage and updates are zero
  std::array<std::array<bool, kAntennas>, kChannels> no_leakage{};
  Counts counts;
  uint16_t sticky = 0;  // channels with a saturation event seen
  std::mt19937_64 rng;

  explicit Bench(VerilatedContext* context, uint64_t seed) : rng(seed) {
    top_ = std::make_unique<Vlrx_canceller>(context);
    for (int c = 0; c < kChannels; c++) {
      streams[c].channel = c;
      signals[c].seed = seed * 31 + (uint64_t)c;
      source[c] = c;
    }
  }

  lrx::Canceller& model() { return model_; }
  bool is_victim(int channel) const { return victim_ >> channel & 1; }
  int latched_source(int channel) const { return latched_source_[channel]; }

  // Register events, taken in the next cycle, or with the next sample when with_sample is set
  void set_enable(uint16_t mask, bool with_sample = false) {
    queue([this, mask] {
      enable = mask;
      apply_enable(mask);
    }, with_sample);
  }
  void set_cancel(uint16_t mask, const std::array<int, kChannels>& sources, bool with_sample = false) {
    queue([this, mask, sources] {
      for (int c = 0; c < kChannels; c++) {
        bool changed = ((mask ^ cancel_enable) >> c & 1) || sources[c] != source[c];
        if (changed && (enable_seen_ >> c & 1)) settings_while_enabled_++;
      }
      cancel_enable = mask;
      source = sources;
      model_.config.enable = mask;
      for (int c = 0; c < kChannels; c++) model_.config.source[c] = sources[c];
    }, with_sample);
  }
  void set_steps(int fast, int slow, bool with_sample = false) {
    queue([this, fast, slow] {
      step_fast = fast;
      step_slow = slow;
      model_.config.step_fast = fast;
      model_.config.step_slow = slow;
    }, with_sample);
  }
  void retune(int channel, uint32_t value, bool with_sample = false) {
    queue([this, channel, value] {
      increment[channel] = value;
      model_.config.phase_increment[channel] = value;
      retune_pulse_ |= (uint16_t)(1u << channel);
      model_.retune(channel);
      for (int v = 0; v < kChannels; v++)
        if (is_victim(v) && (v == channel || latched_source_[v] == channel)) retune_pending_[v] = true;
    }, with_sample);
  }
  int64_t settings_while_enabled() const { return settings_while_enabled_; }

  // Tokens of a channel wait while held, as symbols in flight across a short disable
  void hold_tokens(int channel, bool hold) {
    hold_until_[channel] = hold ? kHeld : cycle_ + 3;
    for (Pending& pending : pending_) pending.held = pending.held || pending.token->symbol.channel == channel;
  }

  // Cycles between the tokens of the quick run after an acquisition
  int run_gap_min = 1;
  int run_gap_max = 80;

  // Reset in mid-traffic: the enables stay, so every enabled channel rises in
  // the first cycle after it, and tokens of bursts that began before it are dropped
  void reset(int cycles) {
    flush_events();
    top_->i_rst_n = 0;
    top_->i_valid = 0;
    top_->i_symbol_valid = 0;
    for (int k = 0; k < cycles; k++) clock(false);
    top_->i_rst_n = 1;
    model_.reset();
    pending_.clear();
    saturation_queue_.clear();
    saturation_due_ = 0;
    sticky = 0;
    reference_check_.reset();
    pending_reference_.reset();
    for (auto& written : written_) written.reset();
    for (auto& slots : ring_) slots = {};
    ring_age_.fill(0);
    victim_ = 0;
    enable_seen_ = 0;
    victims_shown_ = 0;
    for (auto& expect : spec_) expect.reset();
    toggle_.fill(0);
    applied_.fill(0);
    toggle_seen_.fill(false);
    retune_pending_.fill(false);
    resets_++;
    after_reset_ = true;
    events_.push_back([this] { apply_enable(enable); });
  }

  // Every channel starts disabled; a case enables its channels with set_enable
  void start() {
    top_->i_rst_n = 0;
    top_->i_clk = 0;
    top_->i_valid = 0;
    top_->i_symbol_valid = 0;
    enable = 0;
    drive_settings();
    for (int k = 0; k < 4; k++) clock(false);
    top_->i_rst_n = 1;
    model_.config.enable = cancel_enable;
    for (int c = 0; c < kChannels; c++) model_.config.source[c] = source[c];
    model_.config.step_fast = step_fast;
    model_.config.step_slow = step_slow;
    model_.config.phase_increment = increment;
    started_ = true;
  }

  void run(int64_t from, int64_t to) {
    if (!started_) start();
    for (int64_t p = from; p < to; p++) {
      period_ = p;
      update_masks(p);
      if (hook) hook(*this, p, -1);
      if (!events_.empty()) idle();
      drain_due(p);
      for (int c = 0; c < kChannels; c++) {
        if (hook) hook(*this, p, c);
        if (!(enable >> c & 1)) continue;
        uint64_t at = std::max(cycle_, last_any_ + kSpacing + gap());
        if (!short_periods && last_sample_[c] != 0) at = std::max(at, last_sample_[c] + kVictimSpacing);
        if (!events_.empty()) at = std::max(at, cycle_ + 1);
        if (after_reset_) at = cycle_;
        while (cycle_ < at) idle();
        if (!(enable >> c & 1)) continue;
        sample(c, p);
      }
    }
  }

  // Lets the last tokens, events and read-backs through
  void finish_run() {
    flush_events();
    for (int k = 0; k < 2 * kVictimSpacing; k++) idle();
    // The output of a victim's last compute never leaves, so its event need not come
    for (const Saturation& entry : saturation_queue_) {
      if (entry.left != 0)
        fail("cycle " + std::to_string(cycle_) + ": no saturation event for ch " + std::to_string(entry.channel) +
             " from the compute of cycle " + std::to_string(entry.compute));
    }
    saturation_queue_.clear();
    if (sticky != (model_.saturated & saturation_due_))
      fail("saturation events seen on channels " + hex(sticky) + ", model's sticky bits " + hex(model_.saturated));
  }

  void finish() {
    top_->final();
  }

  int64_t resets() const { return resets_; }
  int64_t first_cycle_samples() const { return first_cycle_samples_; }
  int64_t max_saturation_latency() const { return max_saturation_latency_; }
  int64_t saturation_after_output() const { return saturation_after_output_; }
  std::array<int64_t, kChannels> cancelled_after_reset{};
  std::array<int64_t, kChannels> exact_by_channel{};

 private:
  std::unique_ptr<Vlrx_canceller> top_;
  lrx::Canceller model_;
  uint64_t cycle_ = 0;
  uint64_t last_any_ = 0;
  int64_t period_ = 0;
  bool started_ = false;
  bool after_reset_ = false;
  std::array<int64_t, kChannels> rise_period_{};
  int64_t resets_ = 0;
  int64_t first_cycle_samples_ = 0;
  int64_t settings_while_enabled_ = 0;
  int64_t max_saturation_latency_ = 0;
  int64_t saturation_after_output_ = 0;

  std::vector<std::function<void()>> events_;
  std::vector<std::function<void()>> sample_events_;
  uint16_t retune_pulse_ = 0;
  uint16_t acquiring_mask_ = 0;
  uint16_t frame_mask_ = 0;

  // What the bench keeps of the unit's state, from the specification
  uint16_t enable_seen_ = 0;
  uint16_t victim_ = 0;
  std::array<int, kChannels> latched_source_{};
  std::array<int64_t, kChannels> first_period_{};
  std::array<int64_t, kChannels> computes_{};
  std::array<std::array<bool, kAntennas>, kChannels> decided_{};
  std::array<std::array<RingSlot, kSlots>, kChannels> ring_{};
  std::array<int, kChannels> ring_age_{};
  static constexpr uint64_t kHeld = std::numeric_limits<uint64_t>::max();
  std::array<uint64_t, kChannels> hold_until_{};
  std::array<int, kChannels> toggle_{};
  std::array<int, kChannels> toggle_ready_{};
  std::array<bool, kChannels> toggle_seen_{};
  std::array<int, kChannels> applied_{};
  std::array<bool, kChannels> retune_pending_{};
  std::array<std::optional<SpecOutput>, kChannels> spec_;
  std::array<std::array<int, kAntennas>, kChannels> last_exponent_{};
  std::array<std::array<int, kAntennas>, kChannels> last_symbol_exponent_{};

  std::array<uint64_t, kChannels> last_sample_{};
  std::array<int64_t, kChannels> out_period_{};
  std::array<uint64_t, kChannels> out_cycle_{};
  std::array<std::bitset<256>, kChannels> written_{};
  std::vector<Pending> pending_;
  // A saturated compute: its event may come from the compute until shortly after the
  // output leaves with the victim's next sample
  struct Saturation {
    int channel = 0;
    uint64_t compute = 0;
    uint64_t left = 0;
  };
  std::deque<Saturation> saturation_queue_;
  uint16_t saturation_due_ = 0;  // channels with a saturation whose event was seen or whose output left
  struct ReferenceRead {
    int channel;
    int period;
    bool expected;
  };
  std::optional<ReferenceRead> reference_check_;
  uint16_t victims_shown_ = 0;
  uint16_t victims_before_ = 0;
  uint64_t victims_changed_ = 0;

  static std::string hex(unsigned value) {
    char text[16];
    std::snprintf(text, sizeof text, "0x%04x", value);
    return text;
  }

  void queue(std::function<void()> event, bool with_sample) {
    (with_sample ? sample_events_ : events_).push_back(std::move(event));
  }

  void flush_events() {
    if (!events_.empty() || !sample_events_.empty()) {
      for (auto& event : sample_events_) events_.push_back(std::move(event));
      sample_events_.clear();
      idle();
    }
  }

  int gap() {
    uint64_t r = rng() % 16;
    if (r < 10) return 0;
    if (r < 14) return (int)(rng() % 8);
    return (int)(rng() % 200);
  }

  void update_masks(int64_t p) {
    if (acquiring_at) acquiring_mask_ = acquiring_at(p);
    if (frame_at) frame_mask_ = frame_at(p);
  }

  void apply_enable(uint16_t mask) {
    uint16_t rising = mask & ~enable_seen_;
    uint16_t falling = enable_seen_ & ~mask;
    for (int c = 0; c < kChannels; c++) {
      if (rising >> c & 1) {
        if (cancel_enable >> c & 1) victim_ |= (uint16_t)(1u << c);
        latched_source_[c] = source[c];
        first_period_[c] = kNever;
        computes_[c] = 0;
        decided_[c] = {};
        ring_[c] = {};
        retune_pending_[c] = false;
        spec_[c].reset();
        applied_[c] = toggle_[latched_source_[c]];
        last_sample_[c] = 0;
        rise_period_[c] = period_;
      }
      if (falling >> c & 1) {
        victim_ &= (uint16_t)~(1u << c);
        spec_[c].reset();
        last_sample_[c] = 0;
      }
    }
    enable_seen_ = mask;
    model_.set_enable(mask);
  }

  void drive_settings() {
    top_->i_enable = enable;
    top_->i_cancel_enable = cancel_enable;
    uint64_t sources = 0;
    for (int c = 0; c < kChannels; c++) sources |= (uint64_t)(source[c] & 15) << (4 * c);
    top_->i_cancel_source = sources;
    top_->i_step_fast = (uint8_t)step_fast;
    top_->i_step_slow = (uint8_t)step_slow;
    for (int c = 0; c < kChannels; c++) top_->i_phase_increment[c] = increment[c];
    top_->i_retune = retune_pulse_;
    top_->i_acquiring = acquiring_mask_;
    top_->i_frame_active = frame_mask_;
  }

  // Tokens must be in the ring before the first sample of their ready period
  void drain_due(int64_t p) {
    bool due = false;
    for (Pending& pending : pending_) {
      if (pending.token->ready <= p) {
        pending.desired = std::min(pending.desired, cycle_);
        due = true;
      }
    }
    while (due) {
      idle();
      due = false;
      for (const Pending& pending : pending_) due = due || pending.token->ready <= p;
    }
  }

  void idle() { step(-1, 0); }
  void sample(int channel, int64_t p) { step(channel, p); }

  // One clock cycle. Events first, then a symbol, then a sample, as the model takes them.
  void step(int channel, int64_t p) {
    for (auto& event : events_) event();
    events_.clear();
    if (channel >= 0) {
      for (auto& event : sample_events_) event();
      sample_events_.clear();
    }
    drive_settings();
    if (model_.victims() != victims_shown_) {
      victims_before_ = victims_shown_;
      victims_shown_ = model_.victims();
      victims_changed_ = cycle_;
    }
    write_token();

    std::optional<lrx::CfSample> expected;
    lrx::CfSample input;
    top_->i_valid = channel >= 0;
    if (channel < 0 && rng() % 2 == 0)
      for (int k = 0; k < 3; k++) top_->i_sample[k] = (uint32_t)rng();
    if (channel >= 0) {
      input.channel = channel;
      input.period = (int)(p & 255);
      input.lane = signals[channel].at(p);
      input.cycle = cycle_;
      drive_sample(input);
      expected = push(input, p);
      last_any_ = cycle_;
      if (after_reset_) first_cycle_samples_++;
    }
    after_reset_ = false;
    choose_reference();
    clock(true, channel >= 0 ? &input : nullptr, expected ? &*expected : nullptr, p);
    retune_pulse_ = 0;
    top_->i_retune = 0;
  }

  void write_token() {
    top_->i_symbol_valid = 0;
    if (rng() % 2 == 0)
      for (int k = 0; k < 5; k++) top_->i_symbol[k] = (uint32_t)rng();
    auto next = pending_.end();
    for (auto it = pending_.begin(); it != pending_.end(); ++it) {
      if (hold_until_[it->token->symbol.channel] > cycle_) continue;
      if (it->desired <= cycle_ && (next == pending_.end() || it->desired < next->desired)) next = it;
    }
    if (next == pending_.end()) return;
    const Token* token = next->token;
    bool held = next->held;
    pending_.erase(next);
    int s = token->symbol.channel;
    if (!(enable >> s & 1)) return;
    drive_symbol(token->symbol);
    top_->i_symbol_valid = 1;
    model_.push_symbol(token->symbol);

    // The ring as the specification describes it
    int nominal = (token->symbol.period - token->symbol.slip) & 255;
    RingSlot& slot = ring_[s][(size_t)(nominal >> 2) & 15];
    slot = {true, false, nominal, token->symbol.ready, token->symbol.replay, token->symbol.squelch};
    ring_age_[s] = 0;
    if (token->symbol.burst_start) {
      toggle_[s] ^= 1;
      toggle_ready_[s] = token->symbol.ready;
      toggle_seen_[s] = true;
      for (int v = 0; v < kChannels; v++)
        counts.inactive_starts += is_victim(v) && latched_source_[v] == s && !pairing_active(v);
    }
    counts.held_tokens += held;
    counts.tokens++;
    counts.replay_tokens += token->symbol.replay;
    counts.slips += token->drift < 0;
    counts.stuffs += token->drift > 0;
    for (int a = 0; a < kAntennas; a++) {
      if (token->symbol.lane[a].exponent != last_symbol_exponent_[s][a]) counts.symbol_exponent_changes++;
      last_symbol_exponent_[s][a] = token->symbol.lane[a].exponent;
    }
  }

  // Tokens that the source's sample of period p makes available: the quick
  // run after the acquisition, and the real-time symbols shortly after b + 2
  void schedule_tokens(int channel, int64_t p) {
    std::vector<const Token*> tokens = streams[channel].available_at(p);
    uint64_t run_at = cycle_ + 20 + rng() % 180;
    for (const Token* token : tokens) {
      // The timing unit starts afresh at an enable or reset, so older bursts end there
      if (streams[channel].bursts[(size_t)token->burst].start < rise_period_[channel]) continue;
      uint64_t at;
      if (token->run) {
        at = run_at;
        run_at += (uint64_t)(run_gap_min + (int)(rng() % (uint64_t)(run_gap_max - run_gap_min + 1)));
      } else {
        at = cycle_ + 1 + (rng() % 8 == 0 ? 0 : rng() % 400);
      }
      pending_.push_back({at, token});
    }
  }

  int usable(int victim, int compute, int delayed, int& replayed, int& aged) const {
    int count = 0;
    replayed = 0;
    aged = 0;
    for (const RingSlot& slot : ring_[latched_source_[victim]]) {
      if (!(slot.written || slot.aged) || !slot.squelch) continue;
      if (((delayed + kLead - slot.nominal) & 255) >= kTaps) continue;
      if (((compute - slot.ready) & 255) >= 128) continue;
      if (slot.aged) {
        aged++;
        continue;
      }
      count++;
      replayed += slot.replay;
    }
    return count;
  }

  // The 64th sample of a channel after its last token drops its slots
  void age_ring(int channel) {
    if (ring_age_[channel] >= kRingAge || ++ring_age_[channel] < kRingAge) return;
    bool dropped = false;
    for (RingSlot& slot : ring_[channel]) {
      dropped = dropped || slot.written;
      slot.aged = slot.written;
      slot.written = false;
    }
    counts.aged_rings += dropped;
  }

  bool pairing_active(int victim) const {
    int s = latched_source_[victim];
    return s != victim && (enable_seen_ >> s & 1) && !(victim_ >> s & 1);
  }

  std::string where(int channel, int64_t p) const {
    return "cycle " + std::to_string(cycle_) + " ch " + std::to_string(channel) + " period " +
           std::to_string(p & 255) + " (" + std::to_string(p) + ")";
  }

  // A sample: checks against the specification, the model's push and its observation
  lrx::CfSample push(const lrx::CfSample& input, int64_t p) {
    int c = input.channel;
    counts.samples++;
    last_sample_[c] = cycle_;
    if (first_period_[c] == kNever) first_period_[c] = p;
    for (int a = 0; a < kAntennas; a++) {
      if (counts.samples > 1 && input.lane[a].exponent != last_exponent_[c][a] && is_victim(c))
        counts.victim_exponent_changes++;
      last_exponent_[c][a] = input.lane[a].exponent;
    }
    if (streams[c].tokens.size() > 0) schedule_tokens(c, p);
    age_ring(c);

    for (Saturation& entry : saturation_queue_) {
      if (entry.channel == c && entry.left == 0) {
        entry.left = cycle_;
        saturation_due_ |= (uint16_t)(1u << c);
      }
    }
    bool victim = is_victim(c);
    std::optional<SpecOutput> spec = spec_[c];
    spec_[c].reset();
    lrx::CfSample out = model_.push(input, acquiring_mask_, frame_mask_);
    const lrx::CancelObservation& obs = model_.last;
    std::string at = where(c, p);

    if (out.channel != c || out.period != input.period)
      fail(at + ": model output ch " + std::to_string(out.channel) + " period " + std::to_string(out.period));
    if (!victim) {
      counts.wire++;
      if (!same_lane(out.lane[0], input.lane[0]) || !same_lane(out.lane[1], input.lane[1]))
        fail(at + ": model changes a channel that is not a victim, in " + lanes_text(input.lane) + ", out " +
             lanes_text(out.lane));
    } else {
      counts.victim_outputs++;
      check_spec_output(spec, out, at);
      compute(c, p, obs, at);
    }
    out_period_[c] = p;
    out_cycle_[c] = cycle_;
    written_[c].set((size_t)(p & 255));
    return out;
  }

  void check_spec_output(const std::optional<SpecOutput>& spec, const lrx::CfSample& out, const std::string& at) {
    if (!spec) return;
    for (int a = 0; a < kAntennas; a++) {
      const lrx::Lane& x = spec->delayed[a];
      const lrx::Lane& got = out.lane[a];
      std::string lane = at + " antenna " + std::to_string(a) + ": model ";
      if (spec->exact[a] && !same_lane(got, x))
        fail(lane + "output " + lanes_text(out.lane) + ", specification gives the delayed input " +
             lanes_text(spec->delayed));
      if (spec->raised[a] && got.exponent != x.exponent + 1)
        fail(lane + "exponent " + std::to_string(got.exponent) + " of a cancelled sample, delayed exponent " +
             std::to_string(x.exponent));
      if (spec->halved[a] &&
          (got.exponent != x.exponent + 1 || got.i != round_half(x.i) || got.q != round_half(x.q)))
        fail(lane + "output " + lanes_text(out.lane) + " after a clear, specification gives rs(x, 1) of " +
             lanes_text(spec->delayed));
    }
    counts.exact += spec->checked_exact;
    counts.zero_tap += spec->halved[0] || spec->halved[1];
    for (int a = 0; a < kAntennas; a++) {
      const lrx::Lane& x = spec->delayed[a];
      counts.zero_tap_large += spec->halved[a] && std::max(std::abs(x.i), std::abs(x.q)) >= 1024;
    }
  }

  // The compute of output m = p + 1, and what the specification fixes of it
  void compute(int c, int64_t p, const lrx::CancelObservation& obs, const std::string& at) {
    int64_t m = p + 1;
    int64_t n = m - kDelay;
    Lanes delayed{};
    if (n >= first_period_[c]) delayed = signals[c].at(n);
    bool active = pairing_active(c);
    int replayed = 0;
    int aged = 0;
    int used = usable(c, (int)(p & 255), (int)(n & 255), replayed, aged);
    // An inactive pairing has no usable symbols
    if (!active) {
      used = 0;
      replayed = 0;
    }
    counts.aged_matches += active && aged > 0;
    bool first = computes_[c] == 0;
    computes_[c]++;
    if (m % kBlock == 0 || first) {
      for (int a = 0; a < kAntennas; a++) decided_[c][a] = active && delayed[a].exponent < 7 && used > 0;
      for (int a = 0; a < kAntennas; a++)
        counts.passed_full_scale += active && used > 0 && delayed[a].exponent == 7;
    }
    std::array<bool, kAntennas> cancelled{};
    // A block keeps its decision to its end, also when the pairing goes inactive inside it
    for (int a = 0; a < kAntennas; a++) cancelled[a] = decided_[c][a] && delayed[a].exponent < 7;

    // Clears: enable, retune, the source's newest burst start once due, and an
    // inactive pairing, which takes the source's toggle as applied instead
    int cause = 0;
    if (first) cause |= 1;
    if (retune_pending_[c]) cause |= 2;
    retune_pending_[c] = false;
    int s = latched_source_[c];
    bool burst_clear = false;
    if (!active) {
      applied_[c] = toggle_[s];
      cause |= 8;
    } else if (toggle_seen_[s] && applied_[c] != toggle_[s] && ((int)(p & 255) - toggle_ready_[s] & 255) < 128) {
      applied_[c] = toggle_[s];
      burst_clear = true;
      cause |= 4;
    }

    if (!obs.computed || obs.channel != c) {
      fail(at + ": model made no compute for a victim");
      return;
    }
    if (obs.out_period != (int)(m & 255))
      fail(at + ": model computed period " + std::to_string(obs.out_period) + ", expected " +
           std::to_string(m & 255));
    for (int a = 0; a < kAntennas; a++) {
      if (obs.cancelled[a] != cancelled[a])
        fail(at + " antenna " + std::to_string(a) + ": model cancelled " + std::to_string(obs.cancelled[a]) +
             ", specification " + std::to_string(cancelled[a]) + " (pairing " + (active ? "active" : "off") +
             ", usable " + std::to_string(used) + ", delayed exponent " + std::to_string(delayed[a].exponent) +
             ")");
    }
    if (active) {
      counts.usable_checks++;
      if (obs.usable != used || obs.replayed != replayed)
        fail(at + ": model usable " + std::to_string(obs.usable) + " replayed " + std::to_string(obs.replayed) +
             ", ring of the specification " + std::to_string(used) + " and " + std::to_string(replayed));
      counts.full_windows += used == 12;
    }
    bool referenced = (cancelled[0] || cancelled[1]) && used > 0;
    if (obs.referenced != referenced)
      fail(at + ": model referenced " + std::to_string(obs.referenced) + ", specification " +
           std::to_string(referenced));
    int model_cause = obs.cleared ? obs.clear_cause : 0;
    if (model_cause != cause)
      fail(at + ": model clear causes " + std::to_string(model_cause) + ", specification " +
           std::to_string(cause) + (burst_clear ? " (burst start due)" : ""));
    if (first && !(model_cause & 1))
      fail(at + ": model does not report the enable clear at the first compute");
    if (!active && !cancelled[0] && !cancelled[1] && (obs.cancelled[0] || obs.cancelled[1] || obs.saturated))
      fail(at + ": model cancels or saturates a disabled case");

    // What the next output of this victim must be
    SpecOutput spec;
    spec.period = m;
    spec.delayed = delayed;
    bool cleared = obs.cleared || cause != 0;
    for (int a = 0; a < kAntennas; a++) {
      spec.exact[a] = !cancelled[a];
      spec.raised[a] = cancelled[a];
      spec.halved[a] = cancelled[a] && (cleared || no_leakage[c][a]);
      counts.zero_lane += cancelled[a] && no_leakage[c][a];
    }
    bool exact = exact_output && exact_output(c, m);
    if (exact) {
      if (cancelled[0] || cancelled[1]) fail(at + ": the case needs the delayed input, but a lane is cancelled");
      spec.exact = {true, true};
      spec.raised = {false, false};
      spec.halved = {false, false};
      spec.checked_exact = true;
      exact_by_channel[c]++;
    }
    spec_[c] = spec;

    // Counts
    if (obs.rise && computes_[c] <= kRiseWarmup)
      fail(at + ": model rise on sample " + std::to_string(computes_[c]) + " after the enable, inside the warm-up");
    counts.warmup_rises += obs.rise && computes_[c] == kRiseWarmup + 1;
    counts.warmup_ends += computes_[c] == kRiseWarmup + 1;
    if (obs.cancelled[0] || obs.cancelled[1]) {
      counts.cancelled++;
      counts.channel_cancelled[c]++;
      if (resets_ > 0) cancelled_after_reset[c]++;
      if (obs.replayed > 0) counts.replayed++;
      bool other = (acquiring_mask_ >> c & 1) || (frame_mask_ >> c & 1);
      if (obs.slow && !other && obs.usable > 0) counts.slow_rise++;
    }
    for (int a = 0; a < kAntennas; a++) counts.lane_cancelled[a] += obs.cancelled[a];
    if (obs.cleared)
      for (int k = 0; k < 4; k++) counts.clears[(size_t)k] += obs.clear_cause >> k & 1;
    if (obs.saturated) {
      counts.saturations++;
      saturation_queue_.push_back({c, cycle_, 0});
    }
  }

  void choose_reference() {
    if (rng() % 4 != 0) return;
    int c = (int)(rng() % kChannels);
    if (written_[c].none()) return;
    int64_t p = out_period_[c] - (int64_t)(rng() % kReferenceWindow);
    if (!written_[c].test((size_t)(p & 255))) return;
    if (p == out_period_[c] && cycle_ < out_cycle_[c] + 2) return;
    top_->i_reference_channel = (uint8_t)c;
    top_->i_reference_period = (uint8_t)(p & 255);
    pending_reference_ = ReferenceRead{c, (int)(p & 255), model_.reference(c, (int)(p & 255))};
  }
  std::optional<ReferenceRead> pending_reference_;

  void drive_sample(const lrx::CfSample& sample) {
    Bits<3> bits;
    for (int a = 0; a < kAntennas; a++) {
      bits.put(sample.lane[a].q, 12);
      bits.put(sample.lane[a].i, 12);
      bits.put(sample.lane[a].exponent, 3);
    }
    bits.put(sample.period, 8);
    bits.put(sample.channel, 4);
    for (int k = 0; k < 3; k++) top_->i_sample[k] = bits.word[(size_t)k];
  }

  lrx::CfSample read_sample() const {
    std::array<uint32_t, 3> words{};
    for (int k = 0; k < 3; k++) words[(size_t)k] = top_->o_sample[k];
    lrx::CfSample out;
    int low = 0;
    for (int a = 0; a < kAntennas; a++) {
      out.lane[a].q = (int32_t)field(words, low, 12, true);
      out.lane[a].i = (int32_t)field(words, low + 12, 12, true);
      out.lane[a].exponent = (int)field(words, low + 24, 3, false);
      low += 27;
    }
    out.period = (int)field(words, 54, 8, false);
    out.channel = (int)field(words, 62, 4, false);
    return out;
  }

  void drive_symbol(const lrx::Symbol& symbol) {
    Bits<5> bits;
    bits.put(symbol.squelch, 1);
    bits.put(symbol.replay, 1);
    bits.put(symbol.ready, 8);
    bits.put(symbol.slip, 8);
    bits.put(symbol.weights.shift, 3);
    bits.put(symbol.weights.shifted, 1);
    bits.put(symbol.weights.mask, 2);
    bits.put(symbol.power[0], 16);
    bits.put(symbol.power[1], 16);
    bits.put(symbol.timing, 16);
    for (int a = 0; a < kAntennas; a++) {
      bits.put(symbol.lane[a].q, 16);
      bits.put(symbol.lane[a].i, 16);
      bits.put(symbol.lane[a].exponent, 3);
    }
    bits.put(symbol.period, 8);
    bits.put(symbol.burst_start, 1);
    bits.put(symbol.channel, 4);
    if (bits.position != 155) fail("symbol port packing is " + std::to_string(bits.position) + " bits");
    for (int k = 0; k < 5; k++) top_->i_symbol[k] = bits.word[(size_t)k];
  }

  // Evaluates the cycle with the clock low, checks the outputs, then clocks
  void clock(bool check, const lrx::CfSample* input = nullptr, const lrx::CfSample* expected = nullptr,
             int64_t p = 0) {
    top_->i_clk = 0;
    top_->eval();
    if (check) {
      bool valid = input != nullptr;
      if (top_->o_valid != valid)
        fail("cycle " + std::to_string(cycle_) + ": o_valid " + std::to_string(top_->o_valid) + ", i_valid " +
             std::to_string(valid));
      if (valid && top_->o_valid) {
        lrx::CfSample seen = read_sample();
        if (seen.channel != expected->channel || seen.period != expected->period ||
            !same_lane(seen.lane[0], expected->lane[0]) || !same_lane(seen.lane[1], expected->lane[1]))
          fail(where(input->channel, p) + ": expected ch " + std::to_string(expected->channel) + " period " +
               std::to_string(expected->period) + " " + lanes_text(expected->lane) + ", seen ch " +
               std::to_string(seen.channel) + " period " + std::to_string(seen.period) + " " +
               lanes_text(seen.lane));
      }

      // Victim flags, one cycle allowed after a change
      uint16_t shown = (uint16_t)top_->o_victim;
      bool lag = cycle_ == victims_changed_ + 1 && shown == victims_before_;
      if (shown != victims_shown_ && !lag && !(cycle_ == victims_changed_ && shown == victims_before_))
        fail("cycle " + std::to_string(cycle_) + ": o_victim " + hex(shown) + ", model " + hex(victims_shown_));
      if (victim_ != model_.victims())
        fail("cycle " + std::to_string(cycle_) + ": model victims " + hex(model_.victims()) +
             ", specification " + hex(victim_));

      // Saturation events in the order of the model's computes
      if (top_->o_saturation >> 4 & 1) {
        int channel = top_->o_saturation & 15;
        counts.saturation_events++;
        sticky |= (uint16_t)(1u << channel);
        if (saturation_queue_.empty()) {
          fail("cycle " + std::to_string(cycle_) + ": saturation event on ch " + std::to_string(channel) +
               " that the model did not report");
        } else {
          Saturation want = saturation_queue_.front();
          saturation_queue_.pop_front();
          saturation_due_ |= (uint16_t)(1u << want.channel);
          int64_t latency = (int64_t)(cycle_ - want.compute);
          max_saturation_latency_ = std::max(max_saturation_latency_, latency);
          if (want.left != 0) saturation_after_output_++;
          if (want.channel != channel)
            fail("cycle " + std::to_string(cycle_) + ": saturation event on ch " + std::to_string(channel) +
                 ", model's was ch " + std::to_string(want.channel) + " from the compute of cycle " +
                 std::to_string(want.compute));
        }
      }
      while (!saturation_queue_.empty() && saturation_queue_.front().left != 0 &&
             cycle_ > saturation_queue_.front().left + kSaturationLatency) {
        fail("cycle " + std::to_string(cycle_) + ": no saturation event for ch " +
             std::to_string(saturation_queue_.front().channel) + " from the compute of cycle " +
             std::to_string(saturation_queue_.front().compute) + ", output left in cycle " +
             std::to_string(saturation_queue_.front().left));
        saturation_queue_.pop_front();
      }

      // Reference flag of the address driven in the previous cycle
      if (reference_check_) {
        counts.references++;
        bool flag = top_->o_reference;
        if (flag != reference_check_->expected)
          fail("cycle " + std::to_string(cycle_) + ": o_reference of ch " +
               std::to_string(reference_check_->channel) + " period " + std::to_string(reference_check_->period) +
               " is " + std::to_string(flag) + ", model " + std::to_string(reference_check_->expected));
      }
      reference_check_ = pending_reference_;
      pending_reference_.reset();
    }
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    if (cycle_ > kWatchdog) {
      fail("watchdog");
      finish();
      std::exit(1);
    }
  }
};

// Squelch and frame levels in runs that change now and then, per channel
std::function<uint16_t(int64_t)> random_runs(uint64_t seed, int mean) {
  auto state = std::make_shared<std::pair<int64_t, uint16_t>>(-1, 0);
  auto rng = std::make_shared<std::mt19937_64>(seed);
  return [state, rng, mean](int64_t p) {
    if (p != state->first) {
      state->first = p;
      for (int c = 0; c < kChannels; c++)
        if ((*rng)() % (uint64_t)mean == 0) state->second ^= (uint16_t)(1u << c);
    }
    return state->second;
  };
}

// Random drift: a slip or stuff now and then
std::function<int(int, int64_t, int)> random_drift(uint64_t seed, int chance) {
  auto rng = std::make_shared<std::mt19937_64>(seed);
  return [rng, chance](int, int64_t, int slip) {
    if ((*rng)() % (uint64_t)chance != 0) return 0;
    if (slip >= kMaxSlip) return -1;
    if (slip <= -kMaxSlip) return 1;
    return (*rng)() % 2 ? 1 : -1;
  };
}

struct Requirement {
  std::string what;
  int64_t count;
};

void require(const std::string& name, const std::vector<Requirement>& needed) {
  for (const Requirement& r : needed)
    if (r.count <= 0) fail(name + ": no " + r.what + ", which the case exists to exercise");
}

void report(const std::string& name, const Bench& bench) {
  const Counts& k = bench.counts;
  std::printf(
      "%s: %lld samples, %lld victim outputs, %lld cancelled (A %lld, B %lld), %lld with a replayed symbol, "
      "%lld slow from the rise alone, clears enable %lld retune %lld burst start %lld inactive %lld, %lld saturations "
      "(%lld events), %lld exact, %lld after a clear or without leakage (%lld lanes above half scale), %lld unchanged, %lld usable checks (%lld full windows), "
      "%lld reference reads, %lld tokens (%lld replayed, %lld slips, %lld stuffs), exponent changes %lld on "
      "victims and %lld on symbols, %lld full-scale blocks passed, %lld rises right after the warm-up\n",
      name.c_str(), (long long)k.samples, (long long)k.victim_outputs, (long long)k.cancelled,
      (long long)k.lane_cancelled[0], (long long)k.lane_cancelled[1], (long long)k.replayed, (long long)k.slow_rise,
      (long long)k.clears[0], (long long)k.clears[1], (long long)k.clears[2], (long long)k.clears[3],
      (long long)k.saturations,
      (long long)k.saturation_events, (long long)k.exact, (long long)k.zero_tap, (long long)k.zero_tap_large, (long long)k.wire,
      (long long)k.usable_checks, (long long)k.full_windows, (long long)k.references, (long long)k.tokens,
      (long long)k.replay_tokens, (long long)k.slips, (long long)k.stuffs, (long long)k.victim_exponent_changes,
      (long long)k.symbol_exponent_changes, (long long)k.passed_full_scale, (long long)k.warmup_rises);
}

std::array<int, kChannels> own_sources() {
  std::array<int, kChannels> sources{};
  for (int c = 0; c < kChannels; c++) sources[c] = c;
  return sources;
}

// A source whose bursts leak into its victims, with the victims' own noise
void leak_into(Bench& bench, int victim, int source, double leak, double own) {
  Signal& signal = bench.signals[victim];
  signal.raw = false;
  signal.source = &bench.streams[source];
  signal.leak = leak;
  signal.own = own;
  signal.random_gain(bench.rng);
}

// Case: random streams with exponent changes on victims and sources
void case_random(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1300;
  std::array<int, kChannels> sources = own_sources();
  sources[2] = 1;
  sources[5] = 6;
  sources[9] = 8;
  sources[12] = 14;
  sources[15] = 14;
  bench.set_cancel(0x9224, sources);
  for (int c = 0; c < kChannels; c++) bench.increment[c] = (uint32_t)bench.rng();
  for (int s : {1, 6, 8, 14}) {
    Stream& stream = bench.streams[s];
    int64_t start = from + 20 + (int64_t)(bench.rng() % 40);
    while (start < to) {
      Burst burst;
      burst.start = start;
      burst.silent = start + 200 + (int64_t)(bench.rng() % 300);
      burst.exponent_low = 0;
      burst.exponent_high = 7;
      burst.radius = 4000.0 + (double)(bench.rng() % 28000);
      burst.dropout = 0.05;
      burst.drift = random_drift(bench.rng(), 12);
      stream.bursts.push_back(burst);
      start += 250 + (int64_t)(bench.rng() % 300);
    }
    stream.build(to, bench.rng);
  }
  for (int v : {2, 5, 9, 12, 15}) {
    bench.signals[v].raw = true;
    bench.signals[v].exponent_low = 0;
    bench.signals[v].exponent_high = 7;
  }
  leak_into(bench, 5, 6, 0.05, 3000.0);
  bench.acquiring_at = random_runs(bench.rng(), 40);
  bench.frame_at = random_runs(bench.rng(), 60);
  bench.hook = [](Bench& b, int64_t p, int channel) {
    if (channel < 0 || b.rng() % 97 != 0) return;
    b.set_steps((int)(b.rng() % 14), (int)(b.rng() % 20), b.rng() % 2 == 0);
  };
  bench.set_enable(0xFFFF);
  bench.run(from, to);
  bench.finish_run();
  report("random", bench);
  require("random", {{"cancelled output", bench.counts.cancelled},
                     {"output with a replayed symbol", bench.counts.replayed},
                     {"exponent change on a victim", bench.counts.victim_exponent_changes},
                     {"exponent change on a symbol", bench.counts.symbol_exponent_changes},
                     {"slow compute from the rise alone", bench.counts.slow_rise},
                     {"source burst start clear", bench.counts.clears[2]},
                     {"reference read", bench.counts.references}});
}

// Case: slips and stuffs, alternating at the wrap of the period index
void case_slips(Bench& bench) {
  const int64_t from = 400;
  const int64_t to = 1400;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  sources[3] = 0;
  bench.set_cancel(0x000A, sources);
  bench.increment = {};
  Stream& stream = bench.streams[0];
  Burst burst;
  burst.start = from + 30;
  burst.radius = 24000.0;
  burst.exponent_high = 2;
  auto rng = std::make_shared<std::mt19937_64>(bench.rng());
  burst.drift = [rng](int k, int64_t base, int slip) {
    int64_t position = ((base % 256) + 256) % 256;
    if (position >= 224 || position < 32) return slip == 0 ? 1 : -1;
    if ((*rng)() % 10 != 0) return 0;
    return slip >= 0 ? ((*rng)() % 3 == 0 ? 1 : -1) : 1;
  };
  stream.bursts.push_back(burst);
  stream.build(to, bench.rng);
  int alternations = 0;
  for (const Token& token : stream.tokens) {
    int64_t position = ((token.base % 256) + 256) % 256;
    alternations += token.drift != 0 && (position >= 224 || position < 32);
  }
  leak_into(bench, 1, 0, 0.08, 200.0);
  leak_into(bench, 3, 0, 0.02, 500.0);
  bench.set_enable(0x000F);
  bench.run(from, to);
  bench.finish_run();
  report("slips", bench);
  std::printf("slips: %d slips and stuffs near the wrap of the period index\n", alternations);
  require("slips", {{"cancelled output", bench.counts.cancelled},
                    {"slip", bench.counts.slips},
                    {"stuff", bench.counts.stuffs},
                    {"slip or stuff at the wrap", alternations},
                    {"compute with a full window of 12 symbols", bench.counts.full_windows}});
}

// Case: replayed symbols are used only from A + K, and nothing is cancelled during the acquisition
void case_replay(Bench& bench) {
  const int64_t from = 500;
  const int64_t to = 1400;
  std::array<int, kChannels> sources = own_sources();
  sources[5] = 4;
  sources[7] = 4;
  bench.set_cancel(0x00A0, sources);
  Stream& stream = bench.streams[4];
  for (int64_t start : {from + 40, from + 480}) {
    Burst burst;
    burst.start = start;
    burst.radius = 20000.0;
    burst.drift = random_drift(bench.rng(), 20);
    stream.bursts.push_back(burst);
  }
  stream.build(to, bench.rng);
  leak_into(bench, 5, 4, 0.1, 300.0);
  leak_into(bench, 7, 4, 0.03, 300.0);
  int64_t ready = stream.acquired(0) + kReplayWait;
  // Before the first burst's replay is due, the victims keep their delayed input
  bench.exact_output = [ready](int, int64_t m) { return m - 1 < ready; };
  bench.set_enable(0x00F0);
  bench.run(from, to);
  bench.finish_run();
  report("replay", bench);
  require("replay", {{"output with a replayed symbol", bench.counts.replayed},
                     {"source burst start clear", bench.counts.clears[2]},
                     {"exact output before A + K", bench.counts.exact},
                     {"replayed token", bench.counts.replay_tokens},
                     {"cancelled output", bench.counts.cancelled}});
}

// Case: the source goes silent after its burst and its timing unit keeps streaming noise symbols
void case_silent(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1100;
  std::array<int, kChannels> sources = own_sources();
  sources[9] = 8;
  bench.set_cancel(0x0200, sources);
  Stream& stream = bench.streams[8];
  Burst burst;
  burst.start = from + 20;
  burst.silent = from + 420;
  burst.radius = 20000.0;
  burst.drift = random_drift(bench.rng(), 30);
  stream.bursts.push_back(burst);
  stream.build(to, bench.rng);
  int64_t last = 0;
  for (const Token& token : stream.tokens)
    if (token.symbol.squelch) last = std::max(last, token.nominal);
  leak_into(bench, 9, 8, 0.1, 300.0);
  // A block whose first compute has no usable symbol, and every later one, is passed
  int64_t quiet = last + kTaps - kLead;
  bench.exact_output = [quiet](int, int64_t m) {
    int64_t block = floor_div(m, kBlock) * kBlock;
    return block - kDelay > quiet;
  };
  bench.set_enable(0x0300);
  bench.run(from, to);
  bench.finish_run();
  report("silent", bench);
  require("silent", {{"cancelled output before the silence", bench.counts.cancelled},
                     {"exact output after the silence", bench.counts.exact}});
}

// Case: a victim whose block peak is mostly leakage right after its taps are cleared, and full-scale blocks
void case_headroom(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1200;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  bench.set_cancel(0x0002, sources);
  Stream& stream = bench.streams[0];
  for (int64_t start : {from + 20, from + 330, from + 640}) {
    Burst burst;
    burst.start = start;
    burst.radius = 30000.0;
    burst.exponent_low = 2;
    burst.exponent_high = 3;
    stream.bursts.push_back(burst);
  }
  stream.build(to, bench.rng);
  leak_into(bench, 1, 0, 0.1, 50.0);
  // Some blocks near the channel filter's full scale, where the exponent is 7
  bench.signals[1].own_at = [](int64_t n) { return (n / kBlock) % 7 == 3 ? 6000.0 : 1.0; };
  bench.hook = [](Bench& b, int64_t p, int channel) {
    if (channel == 1 && p % 50 == 25) b.retune(1, (uint32_t)b.rng(), true);
  };
  bench.set_enable(0x0003);
  bench.run(from, to);
  bench.finish_run();
  report("headroom", bench);
  require("headroom", {{"output right after a clear", bench.counts.zero_tap},
                       {"sample above half scale right after a clear", bench.counts.zero_tap_large},
                       {"retune clear", bench.counts.clears[1]},
                       {"source burst start clear", bench.counts.clears[2]},
                       {"full-scale block passed", bench.counts.passed_full_scale},
                       {"cancelled output", bench.counts.cancelled}});
}

// Case: taps learned on a strong leakage at the fast step, then the leakage stops while the
// source's symbols stay valid, so the estimate exceeds the victim's block peak
void case_saturation(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1100;
  std::array<int, kChannels> sources = own_sources();
  sources[5] = 4;
  bench.set_cancel(0x0020, sources);
  bench.set_steps(2, 10);
  Stream& stream = bench.streams[4];
  Burst burst;
  burst.start = from + 20;
  burst.radius = 30000.0;
  burst.exponent_low = 3;
  burst.exponent_high = 3;
  stream.bursts.push_back(burst);
  stream.build(to, bench.rng);
  leak_into(bench, 5, 4, 0.05, 20.0);
  const int64_t stop = from + 560;
  bench.signals[5].leak_at = [stop](int64_t n) { return n < stop ? 1.0 : 0.0; };
  bench.set_enable(0x0030);
  bench.run(from, to);
  bench.finish_run();
  report("saturation", bench);
  std::printf("saturation: sticky bits seen 0x%04x, model 0x%04x, longest event latency %lld cycles, %lld events "
              "after the output left\n",
              bench.sticky, bench.model().saturated, (long long)bench.max_saturation_latency(),
              (long long)bench.saturation_after_output());
  require("saturation", {{"saturation in the model", bench.counts.saturations},
                         {"saturation event at the port", bench.counts.saturation_events},
                         {"sticky bit", bench.sticky >> 5 & 1}});
}

// Case: two victims share one source, each with its own taps
void case_shared(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1000;
  std::array<int, kChannels> sources = own_sources();
  sources[9] = 10;
  sources[11] = 10;
  bench.set_cancel(0x0A00, sources);
  for (int c : {9, 10, 11}) bench.increment[c] = 0x01000000u * (uint32_t)c + (uint32_t)(bench.rng() % 4096);
  Stream& stream = bench.streams[10];
  Burst burst;
  burst.start = from + 20;
  burst.radius = 25000.0;
  burst.drift = random_drift(bench.rng(), 25);
  stream.bursts.push_back(burst);
  stream.build(to, bench.rng);
  leak_into(bench, 9, 10, 0.08, 400.0);
  leak_into(bench, 11, 10, 0.2, 100.0);
  bench.acquiring_at = random_runs(bench.rng(), 80);
  bench.set_enable(0x0E00);
  bench.run(from, to);
  bench.finish_run();
  report("shared", bench);
  require("shared", {{"cancelled output of the first victim", bench.counts.channel_cancelled[9]},
                     {"cancelled output of the second victim", bench.counts.channel_cancelled[11]}});
}

// Case: a victim named as its own source, and one whose source is disabled, pass with the delay
void case_own_source(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 800;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 1;
  sources[2] = 3;
  bench.set_cancel(0x0006, sources);
  Stream& stream = bench.streams[1];
  Burst burst;
  burst.start = from + 20;
  stream.bursts.push_back(burst);
  stream.build(to, bench.rng);
  bench.exact_output = [](int, int64_t) { return true; };
  bench.set_enable(0x0007);
  bench.run(from, to);
  bench.finish_run();
  report("own_source", bench);
  require("own_source", {{"exact output of the victim named as its own source", bench.exact_by_channel[1]},
                         {"exact output of the victim with a disabled source", bench.exact_by_channel[2]},
                         {"token of the victim's own stream", bench.counts.tokens}});
  if (bench.counts.cancelled != 0) fail("own_source: a victim without an active pairing was cancelled");
}

// Case: the source becomes a victim at its next enable, and its own victim then passes
void case_source_victim(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1300;
  std::array<int, kChannels> sources = own_sources();
  sources[12] = 13;
  sources[13] = 14;
  bench.set_cancel(0x1000, sources);
  Stream& stream = bench.streams[13];
  Burst burst;
  burst.start = from + 20;
  burst.radius = 20000.0;
  stream.bursts.push_back(burst);
  const int64_t off = from + 500;
  const int64_t on = from + 520;
  stream.build(off, bench.rng);
  leak_into(bench, 12, 13, 0.1, 300.0);
  Stream& other = bench.streams[14];
  Burst second;
  second.start = on + 10;
  other.bursts.push_back(second);
  other.build(to, bench.rng);
  leak_into(bench, 13, 14, 0.1, 300.0);
  bench.hook = [off, on](Bench& b, int64_t p, int channel) {
    if (channel != -1) return;
    std::array<int, kChannels> sources = b.source;
    sources[13] = 14;
    if (p == off) b.set_enable(0x1000);
    if (p == off + 5) b.set_cancel(0x3000, sources);
    if (p == on) b.set_enable(0x7000);
  };
  // From the first block decided after the source's disable, channel 12 passes
  bench.exact_output = [off](int channel, int64_t m) {
    return channel == 12 && floor_div(m, kBlock) * kBlock - 1 >= off;
  };
  bench.set_enable(0x3000);
  bench.run(from, to);
  bench.finish_run();
  report("source_victim", bench);
  require("source_victim", {{"cancelled output before the change", bench.counts.channel_cancelled[12]},
                            {"exact output after the change", bench.exact_by_channel[12]},
                            {"cancelled output of the new victim", bench.counts.channel_cancelled[13]}});
}

// Case: the source's stream stops without a token while its victim runs on, and
// 256 periods after the last positions the victim's windows reach them again
void case_ring_age(Bench& bench) {
  const int64_t from = 300;
  const int64_t stop = from + 200;
  const int64_t to = stop + 330;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  bench.set_cancel(0x0002, sources);
  for (int c : {0, 1}) bench.increment[c] = (uint32_t)bench.rng();
  Stream& stream = bench.streams[0];
  Burst burst;
  burst.start = from + 20;
  burst.radius = 22000.0;
  burst.drift = random_drift(bench.rng(), 30);
  stream.bursts.push_back(burst);
  // Burst starts whose acquisitions are abandoned, so no token follows the stop
  for (int64_t start = stop; start < to; start += 80) {
    Burst abandoned;
    abandoned.start = start;
    stream.bursts.push_back(abandoned);
  }
  stream.build(to, bench.rng);
  int64_t last = 0;
  for (const Token& token : stream.tokens) last = std::max(last, token.nominal);
  leak_into(bench, 1, 0, 0.1, 300.0);
  // From the first block without a usable symbol on, the victim passes, also
  // where its windows come back to the old positions modulo 256
  int64_t quiet = last + kTaps - kLead;
  bench.exact_output = [quiet](int, int64_t m) { return floor_div(m, kBlock) * kBlock - kDelay > quiet; };
  bench.set_enable(0x0003);
  bench.run(from, to);
  bench.finish_run();
  report("ring_age", bench);
  std::printf("ring_age: last position %lld, %lld rings dropped by the age, %lld computes would have used a "
              "dropped entry\n",
              (long long)last, (long long)bench.counts.aged_rings, (long long)bench.counts.aged_matches);
  require("ring_age", {{"cancelled output before the stop", bench.counts.cancelled},
                       {"ring dropped by the age", bench.counts.aged_rings},
                       {"compute that a dropped entry would have served", bench.counts.aged_matches},
                       {"exact output after the stop", bench.counts.exact}});
}

// Case: a pairing goes inactive and active again after its victim learned its taps.
// Channel 0, the source of 1, is disabled for a few cycles around a sample of 1, and a
// symbol in flight reaches the ring after the enable. Channel 2, the source of 3,
// becomes a victim of 0, has a burst start, and is enabled again as a plain source
// while the tail of its quick run is in flight. Channel 3's applied toggle followed
// the burst start, so its taps are not cleared again when the replay becomes due.
void case_source_return(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = from + 460;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  sources[2] = 0;
  sources[3] = 2;
  bench.set_cancel(0x000A, sources);
  for (int c = 0; c < kChannels; c++) bench.increment[c] = 0x00345000u * (uint32_t)(c + 1);
  // A slow quick run, so its tail is still in flight one period after the acquisition
  bench.run_gap_min = 60;
  bench.run_gap_max = 80;
  Burst burst;
  burst.start = from + 20;
  burst.radius = 22000.0;
  burst.drift = random_drift(bench.rng(), 30);
  bench.streams[0].bursts.push_back(burst);
  bench.streams[0].build(to, bench.rng);
  bench.streams[2].bursts.push_back(burst);
  burst.start = from + 260;
  bench.streams[2].bursts.push_back(burst);
  bench.streams[2].build(to, bench.rng);
  leak_into(bench, 1, 0, 0.1, 300.0);
  leak_into(bench, 3, 2, 0.1, 300.0);

  int64_t short_off = 0;
  for (const Token& token : bench.streams[0].tokens) {
    if (!token.run && token.available >= from + 200) {
      short_off = token.available;
      break;
    }
  }
  const int64_t victim_off = from + 250;
  const int64_t victim_on = from + 253;
  const int64_t plain_on = bench.streams[2].acquired(1) + 1;
  auto before = std::make_shared<std::array<int64_t, 2>>();
  bench.hook = [=](Bench& b, int64_t p, int channel) {
    std::array<int, kChannels> settings = b.source;
    // Channel 0 off between the samples of 0 and 1, on again before the sample of 2
    if (p == short_off && channel == 1) {
      b.hold_tokens(0, true);
      b.set_enable(b.enable & (uint16_t)~0x0001);
    }
    if (p == short_off && channel == 2) {
      b.set_enable(b.enable | 0x0001);
      b.hold_tokens(0, false);
      (*before)[0] = b.counts.channel_cancelled[1];
    }
    // Channel 2 a victim, then a plain source again
    if (p == victim_off && channel == -1) {
      b.set_enable(b.enable & (uint16_t)~0x0004);
      b.set_cancel(0x000E, settings);
    }
    if (p == victim_on && channel == -1) b.set_enable(b.enable | 0x0004);
    if (p == plain_on && channel == 3) {
      b.hold_tokens(2, true);
      b.set_enable(b.enable & (uint16_t)~0x0004);
      b.set_cancel(0x000A, settings);
    }
    if (p == plain_on && channel == 4) {
      b.set_enable(b.enable | 0x0004);
      b.hold_tokens(2, false);
      (*before)[1] = b.counts.channel_cancelled[3];
    }
  };
  bench.set_enable(0x000F);
  bench.run(from, to);
  bench.finish_run();
  report("source_return", bench);
  int64_t returned_first = bench.counts.channel_cancelled[1] - (*before)[0];
  int64_t returned_second = bench.counts.channel_cancelled[3] - (*before)[1];
  std::printf("source_return: channel 0 off in period %lld, channel 2 a plain source again in period %lld, "
              "%lld tokens held, cancelled outputs after the return %lld and %lld\n",
              (long long)short_off, (long long)plain_on, (long long)bench.counts.held_tokens,
              (long long)returned_first, (long long)returned_second);
  require("source_return", {{"inactive pairing clear", bench.counts.clears[3]},
                            {"token held over a disable", bench.counts.held_tokens},
                            {"burst start of a source under an inactive pairing", bench.counts.inactive_starts},
                            {"cancelled output of channel 1 after its source returned", returned_first},
                            {"cancelled output of channel 3 after its source returned", returned_second}});
}

// Case: retunes of the victim and of the source clear the taps at the victim's next compute
void case_retune(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1100;
  std::array<int, kChannels> sources = own_sources();
  sources[11] = 10;
  sources[0] = 10;
  bench.set_cancel(0x0801 | 0x0001, sources);
  for (int c = 0; c < kChannels; c++) bench.increment[c] = (uint32_t)bench.rng();
  Stream& stream = bench.streams[10];
  Burst burst;
  burst.start = from + 20;
  burst.radius = 25000.0;
  burst.drift = random_drift(bench.rng(), 40);
  stream.bursts.push_back(burst);
  stream.build(to, bench.rng);
  leak_into(bench, 11, 10, 0.1, 300.0);
  leak_into(bench, 0, 10, 0.05, 300.0);
  auto retuned = std::make_shared<std::array<int, 3>>();
  bench.hook = [retuned](Bench& b, int64_t p, int channel) {
    if (p < 450) return;
    // Victim, source and an unrelated channel, some in the cycle of the victim's sample
    if (channel == 11 && p % 60 == 0) {
      b.retune(11, (uint32_t)b.rng(), p % 120 == 0);
      (*retuned)[0]++;
    }
    if (channel == 10 && p % 60 == 30) {
      b.retune(10, (uint32_t)b.rng(), false);
      (*retuned)[1]++;
    }
    if (channel == 5 && p % 45 == 0) {
      b.retune(5, (uint32_t)b.rng(), false);
      (*retuned)[2]++;
    }
  };
  bench.set_enable(0x0C01);
  bench.run(from, to);
  bench.finish_run();
  report("retune", bench);
  require("retune", {{"retune of the victim", (*retuned)[0]},
                     {"retune of the source", (*retuned)[1]},
                     {"retune clear in the model", bench.counts.clears[1]},
                     {"cancelled output", bench.counts.cancelled}});
}

// Case: both antennas, and a source that does not receive antenna B
void case_antennas(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1000;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  sources[7] = 6;
  bench.set_cancel(0x0082, sources);
  Burst both;
  both.start = from + 20;
  both.radius = 22000.0;
  both.exponent_high = 4;
  bench.streams[0].bursts.push_back(both);
  bench.streams[0].build(to, bench.rng);
  Burst single = both;
  single.antenna_b = false;
  single.start = from + 35;
  bench.streams[6].bursts.push_back(single);
  bench.streams[6].build(to, bench.rng);
  leak_into(bench, 1, 0, 0.1, 300.0);
  leak_into(bench, 7, 6, 0.1, 300.0);
  bench.no_leakage[7][1] = true;
  bench.set_enable(0x00C3);
  bench.run(from, to);
  bench.finish_run();
  report("antennas", bench);
  require("antennas", {{"cancelled sample on antenna A", bench.counts.lane_cancelled[0]},
                       {"cancelled sample on antenna B", bench.counts.lane_cancelled[1]},
                       {"cancelled sample of a source lane that is zero", bench.counts.zero_lane},
                       {"cancelled output of the victim of a single-antenna source",
                        bench.counts.channel_cancelled[7]}});
}

// Case: settings written while the channels are enabled wait for the next enable
void case_settings(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1100;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  bench.set_cancel(0x0002, sources);
  // One step for both, so a rise at the end of a warm-up (the warmup case) does not show here
  bench.set_steps(6, 6);
  Burst burst;
  burst.start = from + 20;
  bench.streams[0].bursts.push_back(burst);
  bench.streams[0].build(to, bench.rng);
  Burst other = burst;
  other.start = from + 40;
  bench.streams[4].bursts.push_back(other);
  bench.streams[4].build(to, bench.rng);
  leak_into(bench, 1, 0, 0.1, 300.0);
  leak_into(bench, 5, 4, 0.1, 300.0);
  auto victims = std::make_shared<std::vector<std::pair<int64_t, uint16_t>>>();
  bench.hook = [victims](Bench& b, int64_t p, int channel) {
    std::array<int, kChannels> moved = b.source;
    if (channel == 3 && p == 500) {
      // Channel 1 to source 4, channel 5 a victim of 4, both while enabled
      moved[1] = 4;
      moved[5] = 4;
      b.set_cancel(0x0022, moved, true);
    }
    if (channel == -1 && p == 600) victims->push_back({p, b.model().victims()});
    if (channel == -1 && p == 700) b.set_enable(0x0011);
    if (channel == -1 && p == 705) b.set_enable(0x0033);
    if (channel == -1 && p == 800) victims->push_back({p, b.model().victims()});
  };
  bench.set_enable(0x0033);
  bench.run(from, to);
  bench.finish_run();
  report("settings", bench);
  if (victims->size() != 2) {
    fail("settings: victim flags were not sampled");
  } else {
    std::printf("settings: victims 0x%04x before and 0x%04x after the next enable, sources %d and %d\n",
                (*victims)[0].second, (*victims)[1].second, bench.latched_source(1), bench.latched_source(5));
    if ((*victims)[0].second != 0x0002) fail("settings: a write while enabled changed the victims");
    if ((*victims)[1].second != 0x0022) fail("settings: the next enable did not take the written setting");
    if (bench.latched_source(1) != 4) fail("settings: channel 1 did not take its new source at its enable");
  }
  require("settings", {{"setting written while enabled", bench.settings_while_enabled()},
                       {"cancelled output of the new victim", bench.counts.channel_cancelled[5]},
                       {"cancelled output", bench.counts.cancelled}});
}

// Case: victims enabled while their source's symbols are usable, with a steady input.
// The slow average follows the short one during the warm-up, so the noise level must
// not read as a rise on the first sample after it, and the step of every compute
// around it matters. A second enable repeats it.
void case_warmup(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1000;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  sources[2] = 0;
  bench.set_cancel(0x0006, sources);
  Burst burst;
  burst.start = from + 20;
  burst.radius = 22000.0;
  bench.streams[0].bursts.push_back(burst);
  bench.streams[0].build(to, bench.rng);
  leak_into(bench, 1, 0, 0.1, 300.0);
  leak_into(bench, 2, 0, 0.05, 200.0);
  bench.hook = [from](Bench& b, int64_t p, int channel) {
    if (channel != -1) return;
    if (p == from + 200) b.set_enable(0x0003);
    if (p == from + 207) b.set_enable(0x0007);
    if (p == from + 450) b.set_enable(0x0005);
    if (p == from + 453) b.set_enable(0x0007);
  };
  bench.set_enable(0x0001);
  bench.run(from, to);
  bench.finish_run();
  report("warmup", bench);
  if (bench.counts.warmup_rises != 0) fail("warmup: the steady input read as a rise right after the warm-up");
  require("warmup", {{"compute on the first sample after the warm-up", bench.counts.warmup_ends},
                     {"cancelled output", bench.counts.cancelled}});
}

// Case: reset in mid-traffic, with a sample in the first cycle after it
void case_reset(Bench& bench) {
  const int64_t from = 300;
  const int64_t to = 1300;
  std::array<int, kChannels> sources = own_sources();
  sources[1] = 0;
  bench.set_cancel(0x0002, sources);
  for (int64_t start : {from + 20, from + 520}) {
    Burst burst;
    burst.start = start;
    burst.radius = 22000.0;
    bench.streams[0].bursts.push_back(burst);
  }
  bench.streams[0].build(to, bench.rng);
  leak_into(bench, 1, 0, 0.1, 300.0);
  bench.signals[2].raw = true;
  bench.hook = [from](Bench& b, int64_t p, int channel) {
    // Channel 0 is not a victim, so its sample right after the reset is the same either way
    if (p == from + 460 && channel == 0) b.reset(3);
  };
  bench.set_enable(0x0007);
  bench.run(from, to);
  bench.finish_run();
  report("reset", bench);
  require("reset", {{"reset", bench.resets()},
                    {"sample in the first cycle after the reset", bench.first_cycle_samples()},
                    {"cancelled output after the reset", bench.cancelled_after_reset[1]}});
}

// Case: every cancellation enable clear, the unit is a wire on every cycle
void case_off(Bench& bench) {
  const int64_t from = 100;
  const int64_t to = 700;
  bench.short_periods = true;
  std::array<int, kChannels> sources{};
  for (int c = 0; c < kChannels; c++) sources[c] = (c + 1) % kChannels;
  bench.set_cancel(0x0000, sources);
  for (int s : {0, 3, 7}) {
    Burst burst;
    burst.start = from + 20 + s;
    burst.drift = random_drift(bench.rng(), 15);
    bench.streams[s].bursts.push_back(burst);
    bench.streams[s].build(to, bench.rng);
  }
  bench.acquiring_at = random_runs(bench.rng(), 20);
  bench.frame_at = random_runs(bench.rng(), 20);
  bench.hook = [](Bench& b, int64_t p, int channel) {
    if (channel == 5 && p % 50 == 0) b.retune((int)(b.rng() % kChannels), (uint32_t)b.rng(), true);
    if (channel == -1 && p % 70 == 0) b.set_steps((int)(b.rng() % 32), (int)(b.rng() % 32));
    if (channel == -1 && p == 400) b.set_enable(0x7F7F);
    if (channel == -1 && p == 420) b.set_enable(0xFFFF);
  };
  bench.set_enable(0xFFFF);
  bench.run(from, to);
  bench.finish_run();
  report("off", bench);
  if (bench.counts.victim_outputs != 0) fail("off: a channel became a victim");
  require("off", {{"sample passed unchanged", bench.counts.wire}, {"token", bench.counts.tokens}});
}

const std::map<std::string, std::function<void(Bench&)>> kCases = {
    {"random", case_random},     {"slips", case_slips},       {"replay", case_replay},
    {"silent", case_silent},     {"headroom", case_headroom}, {"saturation", case_saturation},
    {"shared", case_shared},     {"own_source", case_own_source}, {"source_victim", case_source_victim},
    {"ring_age", case_ring_age}, {"source_return", case_source_return},
    {"retune", case_retune},     {"antennas", case_antennas}, {"settings", case_settings},
    {"reset", case_reset},       {"off", case_off},           {"warmup", case_warmup},
};

}  // namespace
}  // namespace canceller

int main(int argc, char** argv) {
  using namespace canceller;
  std::string name = "random";
  uint64_t seed = 1;
  for (int a = 1; a < argc; a++) {
    std::string arg = argv[a];
    if (arg.rfind("+case=", 0) == 0) name = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
    if (arg.rfind("+messages=", 0) == 0) messages = std::atoi(arg.c_str() + 10);
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randReset(2);
  auto found = kCases.find(name);
  if (found == kCases.end()) {
    std::printf("FAIL: unknown case %s\n", name.c_str());
    return 1;
  }
  {
    Bench bench(context.get(), seed * 1000003 + 17);
    found->second(bench);
    bench.finish();
  }
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  if (failures != 0) {
    std::printf("FAIL: %s: %d errors\n", name.c_str(), failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
