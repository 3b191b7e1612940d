// Frame sync directed tests: branch moves of the estimate, burst starts during a search, the header decision,
// the frame frequency, payload k_sym, a false candidate ahead of the sync word, bit reliabilities and the longest
// input hold
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../model/lrx_model.h"
#include "Vlrx_frame_sync.h"
#include "frame_sync_model.h"
#include "frame_sync_ports.h"
#include "verilated.h"

using namespace lrx_model;

namespace {

constexpr int kChannels = 16;
constexpr uint64_t kWatchdogCycles = 400000;
constexpr int kSector = 8192;

// Each channel keeps one set of weights for the whole run
int channel_weights(int channel) {
  static const int kCodes[8] = {weights_code(1, 0, 0), weights_code(2, 0, 0), weights_code(3, 0, 0),
                                weights_code(3, 0, 1),  weights_code(3, 0, 7), weights_code(3, 1, 0),
                                weights_code(3, 1, 3),  weights_code(3, 1, 7)};
  return kCodes[channel % 8];
}

lrx::Decision bit_true_decision(const FsDecision &d) {
  lrx::Decision b;
  b.channel = d.channel;
  b.burst_start = d.burst_start;
  b.period = d.period;
  b.bits = d.bits;
  b.margin = d.margin;
  b.margin_up = d.margin_up;
  b.diff_phase = d.diff_phase;
  b.frequency = d.frequency;
  b.timing = d.timing;
  b.power = {d.power, d.power_b};
  b.weights.mask = d.weights >> 4 & 3;
  b.weights.shifted = d.weights >> 3 & 1;
  b.weights.shift = d.weights & 7;
  return b;
}

// Events of the bit-true model in the order of EventKind
std::vector<int> bit_true_events(const lrx::FrameSyncEvents &e) {
  std::vector<int> list;
  if (e.crc_failure) list.push_back(kCrcFailure);
  if (e.candidate_overflow) list.push_back(kOverflow);
  if (e.lock) list.push_back(kLock);
  if (e.aborted) list.push_back(kAborted);
  if (e.release) list.push_back(kRelease);
  return list;
}

// The header-due bit of the bit-true model around one decision of a channel
struct DueStep {
  bool before = false;
  bool after = false;
  bool burst_start = false;
  bool crc_failure = false;
  bool lock = false;
};

// Decision with checks on the model before or after it is processed
enum Mark { kNoMark = 0, kQueueBefore = 1, kMagnitudeAfter = 2 };

struct Item {
  FsDecision d;
  int mark = kNoMark;
};

struct Assembled {
  Token open;
  std::vector<int> bits;
  std::vector<int> reliability;
  int last_count = 0;
  bool complete = false;
};

struct Outcome {
  std::vector<Token> tokens[kChannels];
  std::vector<int> events[kChannels];
  std::vector<int> model_events[kChannels];
  // Model state seen at the marked decisions
  std::vector<int> queued_at_mark[kChannels];
  std::vector<size_t> events_at_mark[kChannels];
  std::vector<int> magnitude_at_mark[kChannels];
  // Header checks of the model, in order
  std::vector<FrameSyncModel::HeaderCheck> checks[kChannels];
  // The header-due bit at every decision, in order
  std::vector<DueStep> due[kChannels];
  uint64_t tokens_checked = 0;
};

// A decision offered from `cycle` on until it is taken
struct Offer {
  uint64_t cycle;
  FsDecision d;
};

// Stimulus by the cycle: offers in order, the enables and i_ready from the given cycles on
struct Timeline {
  std::vector<Offer> offers;
  std::vector<std::pair<uint64_t, uint16_t>> enables;
  std::vector<std::pair<uint64_t, bool>> ready;
  uint64_t length = 0;

  void offer(uint64_t cycle, const FsDecision &d) { offers.push_back({cycle, d}); }
};

struct Timed {
  std::vector<Token> tokens[kChannels];
  std::vector<uint64_t> token_cycles[kChannels];
  std::vector<Token> all_tokens;
  std::vector<int> events[kChannels];
  std::vector<uint64_t> event_cycles[kChannels];
  std::vector<int> model_events[kChannels];
  // Per offer: the cycle it was taken and the cycle it was in the control stage
  std::vector<uint64_t> taken;
  std::vector<uint64_t> control;
  // Per cycle, before the cycle's own pushes and pops. Pushes count the decisions' tokens, not the aborts.
  std::vector<size_t> pushed_before;
  std::vector<size_t> popped_before;
  std::vector<bool> ready_out;
  std::vector<uint16_t> frame_open;

  uint64_t event_cycle(int channel, int kind) const {
    for (size_t n = 0; n < events[channel].size(); n++)
      if (events[channel][n] == kind) return event_cycles[channel][n];
    return 0;
  }
};

std::vector<Assembled> assemble(const std::vector<Token> &tokens) {
  std::vector<Assembled> frames;
  for (const Token &t : tokens) {
    if (t.kind == kOpen) {
      Assembled a;
      a.open = t;
      frames.push_back(a);
    } else if (t.kind == kBits && !frames.empty()) {
      for (int b = t.bit_count - 1; b >= 0; b--) {
        frames.back().bits.push_back((t.bits >> b) & 1);
        frames.back().reliability.push_back(reliability_of(t, b));
      }
      if (t.last) {
        frames.back().complete = true;
        frames.back().last_count = t.bit_count;
      }
    }
  }
  return frames;
}

// A frame from the frame format: ramp, sync word, header with its CRC, payload
struct Frame {
  int length = 0;
  int frame_type = 0;
  int frame_sequence = 0;
  std::vector<int> payload;
  std::vector<int> sectors;
};

constexpr int kRampSymbols = 4;
constexpr int kSyncEnd = kRampSymbols + 16;      // first header symbol
constexpr int kLockSymbol = kSyncEnd + 14 - 1;  // completes the header
constexpr int kFirstPayload = kLockSymbol + 1;

class Bench {
 public:
  Bench(Vlrx_frame_sync *dut, uint64_t seed) : dut_(dut), rng_(seed) {}

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  void fail(const std::string &message) {
    if (failures < 40) std::printf("ERROR %s: %s\n", test_.c_str(), message.c_str());
    failures++;
  }

  Frame make_frame(int length) {
    Frame f;
    f.length = length;
    f.frame_type = uniform(0, 15);
    f.frame_sequence = uniform(0, 255);
    int header[40];
    for (int b = 0; b < 12; b++) header[b] = (length >> (11 - b)) & 1;
    for (int b = 0; b < 4; b++) header[12 + b] = (f.frame_type >> (3 - b)) & 1;
    for (int b = 0; b < 8; b++) header[16 + b] = (f.frame_sequence >> (7 - b)) & 1;
    const uint16_t crc = crc16_bits(header, 24);
    for (int b = 0; b < 16; b++) header[24 + b] = (crc >> (15 - b)) & 1;
    // an invalid length gets a short payload, since it is never delivered
    const int coded = length >= 1 && length <= 2000 ? length + 6 * ((length + 248) / 249) : 20;
    std::vector<int> bits(header, header + 40);
    for (int b = 0; b < 8 * coded; b++) {
      f.payload.push_back(uniform(0, 1));
      bits.push_back(f.payload.back());
    }
    while (bits.size() % 3) bits.push_back(0);
    f.sectors.push_back(uniform(0, 7));
    for (int r = 1; r < kRampSymbols; r++) f.sectors.push_back(0);
    for (int i = 0; i < 16; i++) f.sectors.push_back(kSyncWord[i]);
    for (size_t g = 0; g < bits.size(); g += 3)
      f.sectors.push_back(kGrayToSector[(bits[g] << 2) | (bits[g + 1] << 1) | bits[g + 2]]);
    return f;
  }

  // The detector's decision for a true differential sector, a true rotation per
  // symbol and the frequency estimate it subtracts
  FsDecision detect(int channel, int sector, int offset, int estimate) {
    FsDecision d;
    d.channel = channel;
    d.diff_phase = int(wrap_signed(sector * kSector + offset + uniform(-600, 600), 16));
    d.frequency = int(wrap_signed(estimate + uniform(-200, 200), 16));
    d.bits = kSectorToGray[((d.diff_phase - d.frequency + 4096) & 0xFFFF) >> 13];
    detector_margin(d);
    d.timing = uniform(0, 65535);
    d.power = uniform(0, 65535);
    return d;
  }

  // A decision `place` from the centre of its sector, rotated by `offset` and decided against `estimate`
  FsDecision placed(int channel, int sector, int place, int offset, int estimate) {
    FsDecision d;
    d.channel = channel;
    d.diff_phase = int(wrap_signed(sector * kSector + offset + place, 16));
    d.frequency = int(wrap_signed(estimate, 16));
    d.bits = kSectorToGray[((d.diff_phase - d.frequency + 4096) & 0xFFFF) >> 13];
    detector_margin(d);
    d.timing = uniform(0, 65535);
    d.power = uniform(0, 65535);
    return d;
  }

  void begin(const std::string &name) { test_ = name; }

  // o_header_due over all runs
  uint64_t due_checks = 0;
  uint64_t due_high_checks = 0;
  int due_rises = 0;
  int due_held_over_failure = 0;
  int due_cleared_by_failure = 0;
  int due_cleared_by_lock = 0;
  int due_cleared_by_burst_start = 0;

  // The bit-true model takes the decision after the reference, must raise the
  // same events, and gives the header-due bit after it
  DueStep bit_true_step(lrx::FrameSync &bit_true, const FrameSyncModel &model, const FsDecision &d) {
    DueStep step;
    step.before = bit_true.header_due(d.channel);
    std::vector<lrx::FrameToken> tokens;
    lrx::FrameSyncEvents raised;
    const bool referenced = model.reference_flag && model.reference_flag(d.channel, (d.period - kReferenceLag) & 255);
    bit_true.push(bit_true_decision(d), tokens, raised, referenced);
    step.after = bit_true.header_due(d.channel);
    step.burst_start = d.burst_start;
    step.crc_failure = raised.crc_failure;
    step.lock = raised.lock;
    std::vector<int> want = model.events;
    std::sort(want.begin(), want.end());
    if (want != bit_true_events(raised))
      fail("channel " + std::to_string(d.channel) + ": the bit-true model's events differ from the reference's");
    due_rises += step.after && !step.before;
    if (step.before) {
      due_held_over_failure += step.crc_failure && step.after;
      due_cleared_by_failure += step.crc_failure && !step.after;
      due_cleared_by_lock += step.lock;
      due_cleared_by_burst_start += step.burst_start;
    }
    return step;
  }

  // o_header_due against the expected bits, except on the channels in skip
  void compare_due(const bool *expected, uint16_t skip, uint64_t cycle) {
    for (int c = 0; c < kChannels; c++) {
      if (skip >> c & 1) continue;
      const bool rtl = dut_->o_header_due >> c & 1;
      due_checks++;
      due_high_checks += rtl;
      if (rtl != expected[c])
        fail("cycle " + std::to_string(cycle) + " channel " + std::to_string(c) + " o_header_due " +
             std::to_string(rtl) + ", bit-true model " + std::to_string(int(expected[c])));
    }
  }

  // The canceller as the unit sees it: its victims and its reference flags, one mask a period
  uint16_t victims = 0;
  std::array<uint16_t, 256> reference_table{};

  void attach_canceller(FrameSyncModel &model) {
    dut_->i_victim = victims;
    dut_->i_reference = 0;
    reference_next_ = false;
    model.victims = victims;
    model.reference_flag = [this](int channel, int period) {
      return bool((reference_table[period & 255] >> channel) & 1);
    };
  }

  // The flag read in the previous cycle, then this cycle's read
  void answer_reference() {
    dut_->i_reference = reference_next_;
    dut_->eval();
    reference_next_ = (reference_table[dut_->o_reference_period] >> dut_->o_reference_channel) & 1;
  }

  FsDecision burst_start(int channel, int phase) {
    FsDecision d;
    d.channel = channel;
    d.burst_start = true;
    d.diff_phase = int(wrap_signed(phase, 16));
    d.frequency = 0;
    d.bits = kSectorToGray[((d.diff_phase + 4096) & 0xFFFF) >> 13];
    detector_margin(d);
    d.timing = uniform(0, 65535);
    d.power = uniform(0, 65535);
    return d;
  }

  void noise(std::deque<Item> &script, int channel, int count, int offset, int estimate) {
    for (int n = 0; n < count; n++) script.push_back({detect(channel, uniform(0, 7), offset, estimate)});
  }

  // Drives every channel's script with random interleaving and backpressure,
  // checks each token against the model as it leaves, then the events
  void run(const std::string &name, std::deque<Item> (&script)[kChannels], int threshold, int search_length,
           Outcome &out) {
    test_ = name;
    FrameSyncModel model;
    model.threshold = threshold;
    model.search_length = search_length;
    attach_canceller(model);
    std::deque<Token> expected[kChannels];
    lrx::FrameSync bit_true;
    bit_true.sync_threshold = threshold;
    bit_true.search_length = search_length;

    dut_->i_rst_n = 0;
    dut_->i_valid = 0;
    dut_->i_ready = 0;
    dut_->i_mf_valid = 0;
    dut_->i_enable = 0xFFFF;
    dut_->i_sync_threshold = threshold;
    dut_->i_search_length = search_length;
    for (int n = 0; n < 4; n++) tick();
    dut_->i_rst_n = 1;

    // The model takes each decision as it is taken. The header-due bit it
    // gives after the decision is written in the decision's control stage, 8
    // pipeline moves later, and shows from the next cycle on.
    struct InFlight {
      int channel;
      bool due;
      int moves;
    };
    std::vector<InFlight> flight;
    bool due_register[kChannels] = {};

    uint64_t cycle = 0;
    uint64_t last_accept = 0;
    int mf_period = 0;
    int periods_seen = 0;
    int samples_in_period = 0;
    bool pending_valid = false;
    Item pending;
    int run_channel = -1;
    int run_left = 0;
    int stall_left = 0;
    uint64_t tokens_checked = 0;
    uint64_t back_to_back = 0;
    int last_channel = -1;
    bool last_fire = false;

    auto scripts_empty = [&]() {
      for (int c = 0; c < kChannels; c++)
        if (!script[c].empty()) return false;
      return true;
    };
    auto expected_empty = [&]() {
      for (int c = 0; c < kChannels; c++)
        if (!expected[c].empty()) return false;
      return true;
    };

    while (true) {
      if (++cycle > kWatchdogCycles) {
        fail("watchdog after " + std::to_string(cycle) + " cycles");
        return;
      }
      if (scripts_empty() && !pending_valid && expected_empty() && cycle - last_accept > 100) break;

      dut_->i_station_time = 5000000011ull + cycle * 7;
      dut_->i_mf_valid = 0;
      if (cycle % 45 == 1) {
        if (++samples_in_period == 4) {
          samples_in_period = 0;
          mf_period = (mf_period + 1) & 255;
          periods_seen++;
        }
        dut_->i_mf_valid = 1;
        dut_->i_mf_period = mf_period;
        model.mf_sample(mf_period, dut_->i_station_time);
      }

      if (!pending_valid && uniform(0, 99) < 85) {
        if (run_left == 0 || run_channel < 0 || script[run_channel].empty()) {
          std::vector<int> ready;
          for (int c = 0; c < kChannels; c++)
            if (!script[c].empty()) ready.push_back(c);
          run_channel = ready.empty() ? -1 : ready[uniform(0, int(ready.size()) - 1)];
          run_left = uniform(0, 2) == 0 ? uniform(2, 40) : 1;
        }
        if (run_channel >= 0 && !script[run_channel].empty()) {
          pending = script[run_channel].front();
          script[run_channel].pop_front();
          pending.d.period = (mf_period - std::min(uniform(0, 5), periods_seen)) & 255;
          pending.d.power_b = uniform(0, 65535);
          pending.d.weights = channel_weights(run_channel);
          pending_valid = true;
          run_left--;
        }
      }
      dut_->i_valid = pending_valid;
      if (pending_valid) pack_decision(dut_->i_decision, pending.d);

      if (stall_left > 0) {
        stall_left--;
        dut_->i_ready = 0;
      } else {
        if (uniform(0, 499) == 0) stall_left = uniform(10, 60);
        dut_->i_ready = uniform(0, 99) < 75;
      }
      answer_reference();

      compare_due(due_register, 0, cycle);
      if (dut_->o_ready) {
        for (auto it = flight.begin(); it != flight.end();) {
          if (it->moves == 8) {
            due_register[it->channel] = it->due;
            it = flight.erase(it);
          } else {
            ++it;
          }
        }
      }

      const bool in_fire = dut_->i_valid && dut_->o_ready;
      const bool out_fire = dut_->o_valid && dut_->i_ready;

      if (out_fire) {
        const Token got = normalize(unpack_token(dut_->o_token));
        out.tokens[got.channel].push_back(got);
        if (expected[got.channel].empty()) {
          fail("unexpected token " + describe(got));
        } else {
          const Token want = normalize(expected[got.channel].front());
          expected[got.channel].pop_front();
          tokens_checked++;
          if (!(got == want)) fail("token differs from the model, got " + describe(got) + " want " + describe(want));
        }
      }

      const uint8_t ports[5] = {dut_->o_crc_failure, dut_->o_candidate_overflow, dut_->o_sync_lock,
                                dut_->o_aborted_frame, dut_->o_release};
      for (int e = 0; e < 5; e++)
        if (ports[e] & 0x10) out.events[ports[e] & 15].push_back(e);

      if (in_fire) {
        const int c = pending.d.channel;
        if (pending.mark == kQueueBefore) {
          out.queued_at_mark[c].push_back(model.queued(c));
          out.events_at_mark[c].push_back(out.model_events[c].size());
        }
        model.process(pending.d);
        const DueStep step = bit_true_step(bit_true, model, pending.d);
        out.due[c].push_back(step);
        flight.push_back({c, step.after, 0});
        if (pending.mark == kMagnitudeAfter) out.magnitude_at_mark[c].push_back(model.last_magnitude);
        if (model.last_checked) out.checks[c].push_back(model.last_check);
        for (const Token &t : model.tokens) expected[c].push_back(t);
        for (int e : model.events) out.model_events[c].push_back(e);
        if (last_fire && last_channel == c) back_to_back++;
        last_channel = c;
        last_accept = cycle;
        pending_valid = false;
      }
      last_fire = in_fire;
      if (dut_->o_ready)
        for (InFlight &f : flight) f.moves++;
      tick();
    }

    for (int c = 0; c < kChannels; c++) {
      if (out.events[c] != out.model_events[c])
        fail("events on channel " + std::to_string(c) + " differ from the model: got " +
             std::to_string(out.events[c].size()) + ", want " + std::to_string(out.model_events[c].size()));
    }
    std::printf("%s: %llu tokens checked against the model, %llu back-to-back decisions, %llu cycles\n",
                name.c_str(), (unsigned long long)tokens_checked, (unsigned long long)back_to_back,
                (unsigned long long)cycle);
    out.tokens_checked = tokens_checked;
    if (back_to_back == 0) fail("no back-to-back decisions of one channel");
  }

  // Drives a fixed timeline cycle by cycle. The model takes each decision in the cycle the decision is in the
  // control stage, 8 pipeline moves after it was taken (one move per cycle with o_ready high), and drops it when
  // its channel is disabled in that cycle. A falling enable closes the channel in the model in its own cycle.
  void run_timed(const std::string &name, const Timeline &line, int threshold, int search_length, Timed &out) {
    test_ = name;
    FrameSyncModel model;
    model.threshold = threshold;
    model.search_length = search_length;
    attach_canceller(model);
    std::deque<Token> expected[kChannels];
    lrx::FrameSync bit_true;
    bit_true.sync_threshold = threshold;
    bit_true.search_length = search_length;

    dut_->i_rst_n = 0;
    dut_->i_valid = 0;
    dut_->i_ready = 0;
    dut_->i_mf_valid = 0;
    dut_->i_enable = 0xFFFF;
    dut_->i_sync_threshold = threshold;
    dut_->i_search_length = search_length;
    for (int n = 0; n < 4; n++) tick();
    dut_->i_rst_n = 1;

    auto value_at = [](const auto &changes, uint64_t cycle, auto initial) {
      auto value = initial;
      for (const auto &change : changes)
        if (change.first <= cycle) value = change.second;
      return value;
    };

    struct InFlight {
      size_t offer;
      FsDecision d;
      int moves;
    };
    std::vector<InFlight> flight;
    out.taken.assign(line.offers.size(), 0);
    out.control.assign(line.offers.size(), 0);
    size_t next_offer = 0;
    bool offering = false;
    FsDecision offered;
    int mf_period = 0;
    int samples_in_period = 0;
    uint16_t enable_before = 0xFFFF;
    size_t pushed = 0;
    size_t popped = 0;

    for (uint64_t cycle = 0; cycle < line.length; cycle++) {
      out.pushed_before.push_back(pushed);
      out.popped_before.push_back(popped);

      dut_->i_station_time = 7000000019ull + cycle * 11;
      dut_->i_mf_valid = 0;
      if (cycle % 45 == 1) {
        if (++samples_in_period == 4) {
          samples_in_period = 0;
          mf_period = (mf_period + 1) & 255;
        }
        dut_->i_mf_valid = 1;
        dut_->i_mf_period = mf_period;
        model.mf_sample(mf_period, dut_->i_station_time);
      }

      const uint16_t enable = value_at(line.enables, cycle, uint16_t(0xFFFF));
      dut_->i_enable = enable;
      dut_->i_ready = value_at(line.ready, cycle, true);
      if (!offering && next_offer < line.offers.size() && line.offers[next_offer].cycle <= cycle) {
        offered = line.offers[next_offer].d;
        offered.period = mf_period;
        offered.weights = channel_weights(offered.channel);
        offered.power_b = int((next_offer * 7919 + 13) & 0xFFFF);
        offering = true;
      }
      dut_->i_valid = offering;
      if (offering) pack_decision(dut_->i_decision, offered);
      answer_reference();

      // The bit of every decision taken in an earlier control stage; a
      // channel disabled in this cycle is left out
      bool due[kChannels];
      for (int c = 0; c < kChannels; c++) due[c] = bit_true.header_due(c);
      compare_due(due, uint16_t(enable_before & ~enable), cycle);

      const bool moving = dut_->o_ready;
      out.ready_out.push_back(moving);
      out.frame_open.push_back(dut_->o_frame_open);
      if (dut_->o_valid && dut_->i_ready) {
        const Token got = normalize(unpack_token(dut_->o_token));
        out.all_tokens.push_back(got);
        out.tokens[got.channel].push_back(got);
        out.token_cycles[got.channel].push_back(cycle);
        popped++;
        if (expected[got.channel].empty()) {
          fail("unexpected token " + describe(got) + " in cycle " + std::to_string(cycle));
        } else {
          const Token want = normalize(expected[got.channel].front());
          expected[got.channel].pop_front();
          if (!(got == want)) fail("token differs from the model, got " + describe(got) + " want " + describe(want));
        }
      }
      const uint8_t ports[5] = {dut_->o_crc_failure, dut_->o_candidate_overflow, dut_->o_sync_lock,
                                dut_->o_aborted_frame, dut_->o_release};
      for (int e = 0; e < 5; e++) {
        if (ports[e] & 0x10) {
          out.events[ports[e] & 15].push_back(e);
          out.event_cycles[ports[e] & 15].push_back(cycle);
        }
      }

      // Control stage
      if (moving) {
        for (auto it = flight.begin(); it != flight.end();) {
          if (it->moves < 8) {
            ++it;
            continue;
          }
          const FsDecision &d = it->d;
          out.control[it->offer] = cycle;
          if (enable & (1u << d.channel)) {
            model.process(d);
            bit_true_step(bit_true, model, d);
            for (const Token &t : model.tokens) expected[d.channel].push_back(t);
            for (int e : model.events) out.model_events[d.channel].push_back(e);
            pushed += model.tokens.size();
          }
          it = flight.erase(it);
        }
      }
      for (int c = 0; c < kChannels; c++) {
        if ((enable_before >> c & 1) && !(enable >> c & 1)) {
          model.disable(c);
          std::vector<lrx::FrameToken> dropped;
          lrx::FrameSyncEvents closed;
          bit_true.disable_channel(c, dropped, closed);
          for (const Token &t : model.tokens) expected[c].push_back(t);
          for (int e : model.events) out.model_events[c].push_back(e);
        }
      }
      enable_before = enable;

      if (offering && moving) {
        out.taken[next_offer] = cycle;
        flight.push_back({next_offer, offered, 0});
        next_offer++;
        offering = false;
      }
      if (moving)
        for (InFlight &f : flight) f.moves++;
      tick();
    }

    if (next_offer != line.offers.size() || !flight.empty()) fail("the timeline ended with decisions not taken");
    for (int c = 0; c < kChannels; c++) {
      if (!expected[c].empty()) fail("channel " + std::to_string(c) + " is missing " +
                                     std::to_string(expected[c].size()) + " tokens");
      if (out.events[c] != out.model_events[c])
        fail("events on channel " + std::to_string(c) + " differ from the model");
    }
  }

  // A frame's delivery against the transmitter
  void check_frame(int channel, const Assembled &a, const Frame &f, int offset) {
    const std::string where = "channel " + std::to_string(channel);
    if (!a.complete) fail("frame on " + where + " not complete, " + std::to_string(a.bits.size()) + " bits");
    if (a.open.length != f.length || a.open.frame_type != f.frame_type ||
        a.open.frame_sequence != f.frame_sequence)
      fail("header fields on " + where + " differ from the transmitted frame");
    if (a.bits != f.payload) {
      size_t first = 0;
      while (first < std::min(a.bits.size(), f.payload.size()) && a.bits[first] == f.payload[first]) first++;
      fail("payload on " + where + " differs from the transmitted frame from bit " + std::to_string(first) +
           " of " + std::to_string(f.payload.size()));
    }
    const int error = int(wrap_signed(a.open.frequency - offset, 16));
    if (std::abs(error) > 400)
      fail("corrected frequency " + std::to_string(a.open.frequency) + " on " + where + " for offset " +
           std::to_string(offset));
  }

  // Random symbols around a frame may make false candidates, whose failed
  // checks are left out
  void check_events(int channel, std::vector<int> got, const std::vector<int> &want) {
    got.erase(std::remove(got.begin(), got.end(), kCrcFailure), got.end());
    if (got != want) {
      std::string text;
      for (int e : got) text += " " + std::to_string(e);
      fail("events on channel " + std::to_string(channel) + " are" + text);
    }
  }

  int failures = 0;

 private:
  void tick() {
    dut_->i_clk = 1;
    dut_->eval();
    dut_->i_clk = 0;
    dut_->eval();
  }

  Vlrx_frame_sync *dut_;
  bool reference_next_ = false;
  std::mt19937_64 rng_;
  std::string test_;
};

// Header decision as the specification states it, restated in the sector domain: each second choice moves its
// sector, and every pattern is read again and checked with the CRC itself
struct HeaderExpect {
  int bits[42] = {};
  int weakest[4] = {};
  int passing = 0;
  bool strong = false;
  bool eligible13 = false;
  bool crc_pass = false;
  bool lock = false;
  int length = 0;
};

void read_sectors(const int *sector, int *bits) {
  for (int m = 0; m < 14; m++) {
    const int g = kSectorToGray[sector[m] & 7];
    for (int b = 0; b < 3; b++) bits[3 * m + b] = (g >> (2 - b)) & 1;
  }
}

bool crc_good(const int *bits) {
  int received = 0;
  for (int b = 24; b < 40; b++) received = (received << 1) | bits[b];
  return crc16_bits(bits, 24) == received;
}

HeaderExpect expect_header(const int *sector, const bool *up, const int *distance, bool strong) {
  HeaderExpect h;
  h.strong = strong;
  read_sectors(sector, h.bits);
  int moved[14][42];
  bool eligible[14];
  for (int j = 0; j < 14; j++) {
    int s[14];
    std::copy(sector, sector + 14, s);
    s[j] = (s[j] + (up[j] ? 1 : 7)) & 7;
    read_sectors(s, moved[j]);
    eligible[j] = moved[j][40] == h.bits[40] && moved[j][41] == h.bits[41];
  }
  h.eligible13 = eligible[13];
  // the four weakest eligible symbols: smallest distance, then the newest
  std::vector<int> weakest;
  while (weakest.size() < 4) {
    int best = -1;
    for (int j = 0; j < 14; j++) {
      if (!eligible[j] || std::find(weakest.begin(), weakest.end(), j) != weakest.end()) continue;
      if (best < 0 || distance[j] < distance[best] || (distance[j] == distance[best] && j > best)) best = j;
    }
    weakest.push_back(best);
  }
  std::copy(weakest.begin(), weakest.end(), h.weakest);
  int chosen[42];
  const bool decided_good = crc_good(h.bits);
  if (decided_good) {
    h.passing = 1;
    std::copy(h.bits, h.bits + 42, chosen);
  } else {
    for (int out = 0; out < 4; out++) {
      int s[14];
      std::copy(sector, sector + 14, s);
      for (int w = 0; w < 4; w++)
        if (w != out) s[weakest[w]] = (s[weakest[w]] + (up[weakest[w]] ? 1 : 7)) & 7;
      int word[42];
      read_sectors(s, word);
      if (!crc_good(word)) continue;
      h.passing++;
      std::copy(word, word + 42, chosen);
    }
    for (int i = 0; i < 14; i++) {
      if (!eligible[i]) continue;
      for (int j = i; j < 14; j++) {
        if (!eligible[j]) continue;
        int word[42];
        for (int b = 0; b < 42; b++) word[b] = j == i ? moved[i][b] : moved[i][b] ^ moved[j][b] ^ h.bits[b];
        if (!crc_good(word)) continue;
        h.passing++;
        std::copy(word, word + 42, chosen);
      }
    }
  }
  // a candidate that is not strong passes only as decided
  h.crc_pass = h.passing == 1 && (strong || decided_good);
  if (h.crc_pass) std::copy(chosen, chosen + 42, h.bits);
  for (int b = 0; b < 12; b++) h.length = (h.length << 1) | h.bits[b];
  h.lock = h.crc_pass && h.length >= 1 && h.length <= 2000;
  return h;
}

// f_frame of the candidate on the last of 16 decisions, the sum of its sync residuals written out in angles
int expected_f_frame(const std::vector<FsDecision> &window) {
  int sum = 0;
  for (int i = 0; i < 16; i++) {
    const int residual = int(wrap_signed(window[i].diff_phase + 32 - kSector * kSyncWord[i], 16));
    sum += int(std::floor((residual + 32768.0) / 64.0)) - 512;
  }
  return int(wrap_signed(4 * sum, 16));
}

// m of the candidate on the last of 16 decisions: 10-bit phases, 64 directions and the unit-vector tables
constexpr int64_t kStrongMagnitude = 16 * 384 * 384;

int64_t expected_magnitude(const std::vector<FsDecision> &window) {
  int64_t cx = 0, cy = 0;
  for (int i = 0; i < 16; i++) {
    const int phase = ((window[i].diff_phase + 32) >> 6) & 1023;
    const int direction = ((phase + 8) >> 4) & 63;
    const int t = (direction - 8 * kSyncWord[i]) & 63;
    cx += round_half_away(128.0 * std::cos(2.0 * M_PI * t / 64.0));
    cy += round_half_away(128.0 * std::sin(2.0 * M_PI * t / 64.0));
  }
  return cx * cx + cy * cy;
}

// The header decision of a candidate on decision `last`, from the decided phases written out
HeaderExpect expect_after(const std::vector<FsDecision> &sent, int last) {
  const std::vector<FsDecision> window(sent.begin() + last - 15, sent.begin() + last + 1);
  const int f_frame = expected_f_frame(window);
  int sector[14], distance[14];
  bool up[14];
  for (int m = 0; m < 14; m++) {
    const int phase = ((sent[last + 1 + m].diff_phase + 32) >> 6) & 1023;
    const double place = std::fmod(64.0 * phase - f_frame + 4 * 65536.0, 65536.0) / kSector + 0.5;
    const double fraction = place - std::floor(place);
    sector[m] = int(std::floor(place)) & 7;
    up[m] = fraction >= 0.5;
    distance[m] = int(kSector * std::min(fraction, 1 - fraction));
  }
  return expect_header(sector, up, distance, expected_magnitude(window) >= kStrongMagnitude);
}

// Branch moves of the detector's estimate: the estimate starts off by
// start_branch sectors and moves to each new branch at the given payload
// symbol (0 is the first symbol after the lock decision, -1 the last)
struct SlipCase {
  int offset;
  int length;
  int start_branch;
  std::vector<std::pair<int, int>> moves;
};

void test_branch_moves(Bench &bench) {
  const std::vector<SlipCase> cases = {
      {3745, 100, -1, {{40, 0}}},                       // wrong branch at the lock, then right
      {3745, 100, 0, {{25, 1}, {120, 0}}},              // up a sector and back
      {3745, 100, 0, {{10, -1}}},                       // down a sector
      {-3745, 100, 1, {{0, 0}}},                        // first symbol after the lock
      {3745, 100, 3, {{30, 4}, {60, 3}}},               // estimate wraps past half a turn
      {-3745, 100, -4, {{50, -3}}},                     // from the other side of the wrap
      {3121, 60, 0, {{-1, 1}}},                         // last payload symbol
      {0, 150, 0, {{37, 1}, {74, 0}, {111, -1}, {148, 0}, {185, 1}}},
      {3745, 100, -1, {{5, 0}, {6, -1}, {100, 0}}},     // a one-symbol excursion
      {3745, 2000, 0, {{1000, 1}}},                     // longest frame at 600 Hz
      {3745, 100, -1, {}},                              // no move
      {-3121, 80, 2, {{3, 1}, {200, 2}}},
  };
  std::deque<Item> script[kChannels];
  std::vector<Frame> frames;
  int moved_symbols = 0;
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const SlipCase &s = cases[n];
    const Frame f = bench.make_frame(s.length);
    frames.push_back(f);
    const int start = s.offset + kSector * s.start_branch;
    script[c].push_back({bench.burst_start(c, bench.uniform(-32768, 32767))});
    bench.noise(script[c], c, bench.uniform(3, 8), s.offset, start);
    const int payload_symbols = int(f.sectors.size()) - kFirstPayload;
    int branch = s.start_branch;
    for (size_t j = 0; j < f.sectors.size(); j++) {
      const int p = int(j) - kFirstPayload;
      for (const auto &move : s.moves) {
        const int at = move.first < 0 ? payload_symbols + move.first : move.first;
        if (p == at) branch = move.second;
      }
      if (p >= 0 && branch != s.start_branch) moved_symbols++;
      script[c].push_back({bench.detect(c, f.sectors[j], s.offset, s.offset + kSector * branch)});
    }
    bench.noise(script[c], c, 70, s.offset, s.offset + kSector * branch);
  }
  // The lock's correction alone would get these symbols wrong
  if (moved_symbols < 1000) bench.fail("too few payload symbols behind a branch move");

  Outcome out;
  bench.run("branch_moves", script, 320, 60, out);
  if (out.tokens_checked == 0) bench.fail("no token checked");
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (got.size() != 1) {
      bench.fail("channel " + std::to_string(c) + " delivered " + std::to_string(got.size()) + " frames");
      continue;
    }
    bench.check_frame(c, got[0], frames[n], cases[n].offset);
    bench.check_events(c, out.events[c], {kLock, kRelease});
  }
  std::printf("branch_moves: %zu frames, %d payload symbols behind a branch move\n", cases.size(), moved_symbols);
}

// Burst starts on searching channels with candidates queued, threshold 320
void test_burst_start_in_search(Bench &bench) {
  std::deque<Item> script[kChannels];
  Frame frames[kChannels];
  Frame first_frame;
  const int offset = 3121;

  // Channels 0 to 2: a sync word and part of its header, then a burst start
  // and a whole frame. Channel 3: the same after a frame, from the search that
  // follows the frame end.
  const int cut_header[4] = {5, 12, 13, 7};
  for (int c = 0; c < 4; c++) {
    script[c].push_back({bench.burst_start(c, 1000)});
    bench.noise(script[c], c, 6, offset, offset);
    if (c == 3) {
      first_frame = bench.make_frame(40);
      for (int s : first_frame.sectors) script[c].push_back({bench.detect(c, s, offset, offset)});
      bench.noise(script[c], c, 4, offset, offset);
    }
    const Frame cut = bench.make_frame(bench.uniform(20, 80));
    for (int j = 0; j < kSyncEnd + cut_header[c]; j++)
      script[c].push_back({bench.detect(c, cut.sectors[j], offset, offset)});
    script[c].push_back({bench.burst_start(c, -7000), kQueueBefore});
    bench.noise(script[c], c, 6, offset, offset);
    frames[c] = bench.make_frame(bench.uniform(20, 80));
    for (int s : frames[c].sectors) script[c].push_back({bench.detect(c, s, offset, offset)});
    bench.noise(script[c], c, 70, offset, offset);
  }

  // Channel 4: a sync word across a burst start, with a good header after it.
  // The window that ends on the last sync symbol correlates fully, but the
  // fill count restarted at the burst start.
  {
    const int c = 4;
    frames[c] = bench.make_frame(30);
    script[c].push_back({bench.burst_start(c, 0)});
    bench.noise(script[c], c, 20, 0, 0);
    for (int j = 0; j < kSyncEnd; j++) {
      const int i = j - kRampSymbols;
      if (i == 13) {
        script[c].push_back({bench.burst_start(c, kSyncWord[13] * kSector)});
      } else {
        script[c].push_back({bench.detect(c, frames[c].sectors[j], 0, 0), i == 15 ? kMagnitudeAfter : kNoMark});
      }
    }
    for (size_t j = kSyncEnd; j < kSyncEnd + 14 + 20; j++)
      script[c].push_back({bench.detect(c, frames[c].sectors[j], 0, 0)});
    bench.noise(script[c], c, 70, 0, 0);
  }

  Outcome out;
  bench.run("burst_start_in_search", script, 320, 60, out);
  if (out.tokens_checked == 0) bench.fail("no token checked");
  for (int c = 0; c < 4; c++) {
    if (out.queued_at_mark[c].size() != 1 || out.queued_at_mark[c][0] != 1)
      bench.fail("channel " + std::to_string(c) + " had no candidate queued at the burst start");
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    const size_t want = c == 3 ? 2 : 1;
    if (got.size() != want) {
      bench.fail("channel " + std::to_string(c) + " delivered " + std::to_string(got.size()) + " frames");
      continue;
    }
    if (c == 3) bench.check_frame(c, got[0], first_frame, offset);
    bench.check_frame(c, got.back(), frames[c], offset);
    if (c == 3) {
      bench.check_events(c, out.events[c], {kLock, kRelease, kLock, kRelease});
    } else {
      bench.check_events(c, out.events[c], {kLock, kRelease});
    }
  }
  if (out.magnitude_at_mark[4].size() != 1 || out.magnitude_at_mark[4][0] < 16 * 320 * 320)
    bench.fail("the sync word across the burst start does not correlate");
  if (!out.tokens[4].empty()) bench.fail("channel 4 sent tokens for a sync word across a burst start");
  bench.check_events(4, out.events[4], {kRelease});
}

// Burst starts with up to four candidates queued, threshold 0 (every symbol
// with a full window is a candidate)
void test_burst_start_full_queue(Bench &bench) {
  std::deque<Item> script[kChannels];
  const int before[5] = {17, 19, 20, 30, 45};
  int redrawn = 0;
  for (int c = 0; c < 5; c++) {
    // A check of random symbols can pass, which would lock the channel, so such noise is drawn again. A random
    // window is rarely strong, so this takes a header whose CRC holds as decided. The queue takes decisions 16
    // to 19, 30 to 33 and 44 to 47, each checked 14 later.
    std::vector<FsDecision> sent;
    for (int attempt = 0; attempt < 20; attempt++) {
      sent.assign(1, bench.burst_start(c, 0));
      for (int n = 0; n < before[c]; n++) sent.push_back(bench.detect(c, bench.uniform(0, 7), 0, 0));
      bool lock = false;
      for (int k = 16; k + 14 <= before[c]; k++)
        if ((k - 16) % 14 < 4 && expect_after(sent, k).lock) lock = true;
      if (!lock) break;
      redrawn++;
    }
    for (const FsDecision &d : sent) script[c].push_back({d});
    script[c].push_back({bench.burst_start(c, 0), kQueueBefore});
    // One short of a full window, so the new stream makes no candidate
    bench.noise(script[c], c, 15, 0, 0);
  }
  Outcome out;
  bench.run("burst_start_full_queue", script, 0, 255, out);
  const int want_queued[5] = {2, 4, 4, 4, 4};
  for (int c = 0; c < 5; c++) {
    if (out.queued_at_mark[c].size() != 1 || out.queued_at_mark[c][0] != want_queued[c]) {
      bench.fail("channel " + std::to_string(c) + " did not have " + std::to_string(want_queued[c]) +
                 " candidates queued at the burst start");
      continue;
    }
    // Nothing after the burst start: the queued candidates are never checked
    if (out.model_events[c].size() != out.events_at_mark[c][0])
      bench.fail("the model raised events after the burst start on channel " + std::to_string(c));
  }
  std::printf("burst_start_full_queue: %d noise streams drawn again\n", redrawn);
}

// A header symbol as decided against f_frame: its sector and its place from the sector's centre
struct Placed {
  int sector;
  int place;
};

// Decided a sector towards `toward` from the truth, `margin` past the edge, so its second choice is the truth
Placed wrong_by(int truth, int toward, int margin) { return {(truth + toward) & 7, -toward * (4096 - margin)}; }

// Right, `margin` inside its edge towards `toward`, so its second choice is that neighbour
Placed near_to(int truth, int toward, int margin) { return {truth & 7, toward * (4096 - margin)}; }

// Gray bit (0 for b0) that a move of `sector` towards `toward` changes
int moved_bit(int sector, int toward) {
  const int changed = kSectorToGray[sector & 7] ^ kSectorToGray[(sector + toward) & 7];
  return changed == 4 ? 0 : changed == 2 ? 1 : 2;
}

struct HeaderCase {
  HeaderCase(const std::string &case_name, const Frame &case_frame) : name(case_name), frame(case_frame) {}
  std::string name;
  Frame frame;
  Placed header[14] = {};
  HeaderExpect expect;
  bool want_lock = false;
  bool payload_as_sent = true;
};

// Sync symbols exactly on their sectors rotated by kOffset and an estimate of kOffset, so f_frame is kOffset and
// every header symbol lands where its case puts it
constexpr int kHeaderOffset = 2048;

void test_header_decision(Bench &bench) {
  bench.begin("header_decision");
  std::vector<HeaderCase> cases;
  // every case here sends the sync word on its sectors, and the second choices need it to be strong
  std::vector<FsDecision> sync_word(16);
  for (int i = 0; i < 16; i++) sync_word[i].diff_phase = int(wrap_signed(kSyncWord[i] * kSector + kHeaderOffset, 16));
  const int64_t sync_magnitude = expected_magnitude(sync_word);
  const bool strong = sync_magnitude >= kStrongMagnitude;
  if (!strong) bench.fail("the sync word at f_frame 2048 is not strong, m " + std::to_string(sync_magnitude));
  auto clean = [&](HeaderCase &c) {
    for (int m = 0; m < 14; m++) c.header[m] = {c.frame.sectors[kSyncEnd + m], 64 * (m % 5 - 2)};
  };
  auto truth = [&](const HeaderCase &c, int m) { return c.frame.sectors[kSyncEnd + m]; };
  // the place lands on the 64-unit step of the phase, since the sector and the offset are whole steps
  auto expect_of = [&](const HeaderCase &c) {
    int sector[14], distance[14];
    bool up[14];
    for (int m = 0; m < 14; m++) {
      const int place = 64 * int(std::floor((c.header[m].place + 32) / 64.0));
      sector[m] = c.header[m].sector & 7;
      up[m] = place >= 0;
      distance[m] = 4096 - std::abs(place);
    }
    return expect_header(sector, up, distance, strong);
  };
  auto add = [&](HeaderCase c, bool want_lock) {
    c.expect = expect_of(c);
    c.want_lock = want_lock;
    if (c.expect.lock != want_lock) bench.fail(c.name + ": the case does not read as intended");
    cases.push_back(c);
  };
  // Frames are drawn until the case reads as intended, because about 2 % of two-error headers have a second
  // pair with the same syndrome and are refused
  int redrawn = 0;
  auto add_drawn = [&](const std::string &name, bool want_lock, const std::function<bool(HeaderCase &)> &shape) {
    for (int attempt = 0; attempt < 50; attempt++) {
      HeaderCase c{name, bench.make_frame(bench.uniform(20, 120))};
      clean(c);
      if (shape(c) && (expect_of(c).lock == want_lock || attempt == 49)) {
        add(c, want_lock);
        return;
      }
      redrawn++;
    }
  };

  add_drawn("one second-choice error", true, [&](HeaderCase &c) {
    const int m = bench.uniform(0, 12);
    c.header[m] = wrong_by(truth(c, m), bench.uniform(0, 1) ? 1 : -1, 150);
    return true;
  });
  add_drawn("two second-choice errors", true, [&](HeaderCase &c) {
    c.header[2] = wrong_by(truth(c, 2), 1, 100);
    c.header[9] = wrong_by(truth(c, 9), -1, 700);
    return true;
  });
  // symbol 13 wrong in b0, header bit 39, which its second choice repairs
  add_drawn("symbol 13 wrong in its header bit", true, [&](HeaderCase &c) {
    int toward = 0;
    for (int t : {1, -1})
      if (moved_bit(truth(c, 13), t) == 0) toward = t;
    if (toward == 0) return false;
    c.header[13] = wrong_by(truth(c, 13), toward, 200);
    c.header[6] = wrong_by(truth(c, 6), -toward, 300);
    return true;
  });
  // symbol 13 ineligible: one error elsewhere must still be the only passing pattern
  add_drawn("one error with symbol 13 ineligible", true, [&](HeaderCase &c) {
    const int toward = moved_bit(truth(c, 13), 1) != 0 ? 1 : -1;
    c.header[13] = near_to(truth(c, 13), toward, 150);
    c.header[4] = wrong_by(truth(c, 4), 1, 120);
    return true;
  });
  if (cases.back().expect.eligible13) bench.fail("symbol 13 was meant to be ineligible");
  // symbol 13 wrong in a payload bit: the header is right and the lock keeps the decided payload bits
  add_drawn("symbol 13 wrong in a payload bit", true, [&](HeaderCase &c) {
    const int toward = moved_bit(truth(c, 13), 1) != 0 ? 1 : -1;
    c.header[13] = wrong_by(truth(c, 13), toward, 150);
    c.payload_as_sent = false;
    return true;
  });
  if (cases.back().expect.eligible13) bench.fail("the payload-bit error of symbol 13 was meant to be ineligible");
  add_drawn("three errors among the four weakest", true, [&](HeaderCase &c) {
    for (int m : {1, 5, 11}) c.header[m] = wrong_by(truth(c, m), bench.uniform(0, 1) ? 1 : -1, 250);
    return true;
  });
  add_drawn("three errors, one outside the four weakest", false, [&](HeaderCase &c) {
    for (int m : {1, 5}) c.header[m] = wrong_by(truth(c, m), bench.uniform(0, 1) ? 1 : -1, 250);
    c.header[11] = wrong_by(truth(c, 11), 1, 1500);
    for (int m : {0, 3, 8, 12}) c.header[m] = near_to(truth(c, m), bench.uniform(0, 1) ? 1 : -1, 600);
    return true;
  });
  add_drawn("four errors", false, [&](HeaderCase &c) {
    for (int m : {0, 4, 8, 12}) c.header[m] = wrong_by(truth(c, m), m & 4 ? 1 : -1, 200 + 25 * m);
    return true;
  });
  // the example of the specification: 320 at symbols 2, 7 and 12, 384 at symbol 5, weakest 12, 7, 2 and 5
  add_drawn("errors at the weakest of the example", true, [&](HeaderCase &c) {
    for (int m : {2, 7, 12}) c.header[m] = wrong_by(truth(c, m), 1, 320);
    c.header[5] = near_to(truth(c, 5), -1, 384);
    return true;
  });
  if (cases.back().expect.weakest[0] != 12 || cases.back().expect.weakest[1] != 7 ||
      cases.back().expect.weakest[2] != 2 || cases.back().expect.weakest[3] != 5)
    bench.fail("the example does not pick symbols 12, 7, 2 and 5");
  // five at 320: the four newest are the weakest, so an error at symbol 0 is out of reach
  add_drawn("five tied, errors at the newest", true, [&](HeaderCase &c) {
    for (int m : {12, 7, 5}) c.header[m] = wrong_by(truth(c, m), -1, 320);
    for (int m : {2, 0}) c.header[m] = near_to(truth(c, m), 1, 320);
    return true;
  });
  add_drawn("five tied, an error at the oldest", false, [&](HeaderCase &c) {
    for (int m : {12, 7, 0}) c.header[m] = wrong_by(truth(c, m), -1, 320);
    for (int m : {5, 2}) c.header[m] = near_to(truth(c, m), 1, 320);
    return true;
  });
  for (int length : {2001, 0, 4095}) {
    // a valid CRC over an invalid length, reached by one flip
    HeaderCase c{"invalid length " + std::to_string(length) + " after the flip", bench.make_frame(length)};
    clean(c);
    c.header[7] = wrong_by(truth(c, 7), -1, 130);
    add(c, false);
    if (!cases.back().expect.crc_pass) bench.fail(c.name + ": the flip was meant to pass the CRC");
  }
  {
    HeaderCase c{"invalid length 3000 as decided", bench.make_frame(3000)};
    clean(c);
    add(c, false);
  }

  // Two pairs with one syndrome: H2 = H1 + x^s g(x) moves four header bits in four symbols, each a neighbour
  // step. Two symbols are decided as in H2 with their second choice back to H1, the other two as in H1 with
  // their second choice towards H2. The control turns the second choices of those two the other way.
  bool found = false;
  for (int attempt = 0; attempt < 2000 && !found; attempt++) {
    const Frame frame = bench.make_frame(bench.uniform(20, 60));
    for (int shift = 0; shift <= 23 && !found; shift++) {
      std::vector<int> symbols, towards;
      for (int bit = 39; bit >= 0; bit--) {
        const int power = 39 - bit;  // polynomial term of header bit `bit`
        const int term = power - shift;
        if (term < 0 || !((0x11021 >> term) & 1)) continue;
        const int m = bit / 3;
        const int sector = frame.sectors[kSyncEnd + m];
        const int other = kGrayToSector[kSectorToGray[sector] ^ (4 >> (bit % 3))];
        const int step = (other - sector) & 7;
        if ((step != 1 && step != 7) || (!symbols.empty() && symbols.back() == m)) break;
        symbols.push_back(m);
        towards.push_back(step == 1 ? 1 : -1);
      }
      if (symbols.size() != 4) continue;
      found = true;
      HeaderCase c{"two pairs matching one syndrome", frame};
      clean(c);
      for (int k = 0; k < 2; k++) c.header[symbols[k]] = wrong_by(truth(c, symbols[k]), towards[k], 140 + 50 * k);
      HeaderCase control = c;
      control.name = "two pairs, the second turned away";
      for (int k = 2; k < 4; k++) {
        c.header[symbols[k]] = near_to(truth(c, symbols[k]), towards[k], 140 + 50 * k);
        control.header[symbols[k]] = near_to(truth(c, symbols[k]), -towards[k], 140 + 50 * k);
      }
      // the control itself may have a third matching pair, so such a frame is passed over
      if (!expect_of(control).lock) {
        found = false;
        redrawn++;
        continue;
      }
      // a triple of the weakest and a single on the same four symbols
      HeaderCase three{"a triple and a single matching one syndrome", frame};
      clean(three);
      for (int k = 0; k < 3; k++)
        three.header[symbols[k]] = wrong_by(truth(three, symbols[k]), towards[k], 200 + 100 * k);
      HeaderCase three_control = three;
      three_control.name = "a triple, the single turned away";
      three.header[symbols[3]] = near_to(truth(three, symbols[3]), towards[3], 1500);
      three_control.header[symbols[3]] = near_to(truth(three, symbols[3]), -towards[3], 1500);
      if (!expect_of(three_control).lock) {
        found = false;
        redrawn++;
        continue;
      }
      add(c, false);
      if (cases.back().expect.passing != 2) bench.fail("the two-pair case does not have two passing patterns");
      add(control, true);
      add(three, false);
      if (cases.back().expect.passing != 2) bench.fail("the triple and single do not both pass");
      add(three_control, true);
    }
  }
  if (!found) bench.fail("no header with two pairs matching one syndrome found");

  // one case a channel, 16 at a time
  for (size_t first = 0; first < cases.size(); first += kChannels) {
    const size_t count = std::min(cases.size() - first, size_t(kChannels));
    std::deque<Item> script[kChannels];
    for (size_t n = 0; n < count; n++) {
      const int c = int(n);
      const HeaderCase &h = cases[first + n];
      script[c].push_back({bench.burst_start(c, bench.uniform(-32768, 32767))});
      bench.noise(script[c], c, bench.uniform(3, 8), kHeaderOffset, kHeaderOffset);
      for (int j = 0; j < kSyncEnd; j++)
        script[c].push_back({bench.placed(c, h.frame.sectors[j], 0, kHeaderOffset, kHeaderOffset)});
      for (int m = 0; m < 14; m++)
        script[c].push_back({bench.placed(c, h.header[m].sector, h.header[m].place, kHeaderOffset, kHeaderOffset)});
      for (size_t j = kFirstPayload; j < h.frame.sectors.size(); j++)
        script[c].push_back({bench.detect(c, h.frame.sectors[j], kHeaderOffset, kHeaderOffset)});
      bench.noise(script[c], c, 70, kHeaderOffset, kHeaderOffset);
    }

    Outcome out;
    bench.run("header_decision", script, 320, 60, out);
    if (out.tokens_checked == 0) bench.fail("no token checked");
    for (size_t n = 0; n < count; n++) {
      const int c = int(n);
      const HeaderCase &h = cases[first + n];
      const std::vector<Assembled> got = assemble(out.tokens[c]);
      if (h.want_lock) {
        if (got.size() != 1) {
          bench.fail(h.name + ": delivered " + std::to_string(got.size()) + " frames");
          continue;
        }
        Frame want = h.frame;
        want.payload[0] = h.expect.bits[40];
        want.payload[1] = h.expect.bits[41];
        const bool changed = want.payload[0] != h.frame.payload[0] || want.payload[1] != h.frame.payload[1];
        if (changed == h.payload_as_sent) bench.fail(h.name + ": symbol 13's payload bits are not as intended");
        bench.check_frame(c, got[0], want, kHeaderOffset);
        if (got[0].open.frequency != kHeaderOffset)
          bench.fail(h.name + ": frequency " + std::to_string(got[0].open.frequency) + ", f_frame is 2048");
        bench.check_events(c, out.events[c], {kLock, kRelease});
      } else {
        if (!got.empty()) bench.fail(h.name + ": locked");
        if (out.events[c].empty() || out.events[c][0] != kCrcFailure)
          bench.fail(h.name + ": the first event is not a failed header check");
      }
    }
  }
  std::printf("header_decision: %zu cases, %d frames drawn again\n", cases.size(), redrawn);
}

// Frame frequency: the sum of the sync residuals, whatever the detector's estimate. The example of the
// specification, its mirror, a given sum of 3,700 under a wrong-branch estimate, half a turn a symbol, and
// noisy wrong-branch estimates at +-600 Hz.
void test_frame_frequency(Bench &bench) {
  bench.begin("frame_frequency");
  struct FrequencyCase {
    std::string name;
    int sync_offset;  // rotation of the sync symbols, or a sum of residual steps times 4 when `shares`
    bool shares;
    int offset;       // rotation of header and payload
    int estimate;
    bool noisy;
    int want;         // f_frame, or 1 for the written-out formula alone
  };
  const std::vector<FrequencyCase> cases = {
      {"600 Hz without noise", 3745, false, 3745, 3745, false, 3776},
      {"-600 Hz without noise", -3745, false, -3745, -3745, false, -3776},
      {"sum 3700 under an estimate a sector off", 3700, true, 3745, -4447, false, 3700},
      {"half a turn a symbol", -32768, false, -32768, -32768, false, -32768},
      {"wrong branch at +600 Hz", 3745, false, 3745, 3745 - kSector, true, 1},
      {"wrong branch at -600 Hz", -3745, false, -3745, -3745 + kSector, true, 1},
      {"three branches off at +600 Hz", 3745, false, 3745, 3745 + 3 * kSector, true, 1},
  };
  std::deque<Item> script[kChannels];
  std::vector<Frame> frames;
  std::vector<int> want(cases.size());
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const FrequencyCase &k = cases[n];
    const Frame f = bench.make_frame(bench.uniform(10, 90));
    frames.push_back(f);
    script[c].push_back({bench.burst_start(c, 0)});
    bench.noise(script[c], c, bench.uniform(3, 8), k.offset, k.estimate);
    std::vector<FsDecision> sent;
    for (size_t j = 0; j < f.sectors.size(); j++) {
      FsDecision d;
      if (k.noisy) {
        d = bench.detect(c, f.sectors[j], k.offset, k.estimate);
      } else if (k.shares && j >= size_t(kRampSymbols) && j < size_t(kSyncEnd)) {
        // 16 residuals summing to sync_offset / 4 in 64-unit steps
        const int i = int(j) - kRampSymbols;
        const int total = k.sync_offset / 4;
        const int share = (total - (total % 16 + 16) % 16) / 16 + (i < (total % 16 + 16) % 16 ? 1 : 0);
        d = bench.placed(c, f.sectors[j], 64 * share, 0, k.estimate);
      } else {
        d = bench.placed(c, f.sectors[j], k.offset, 0, k.estimate);
      }
      sent.push_back(d);
      script[c].push_back({d});
    }
    const std::vector<FsDecision> window(sent.begin() + kRampSymbols, sent.begin() + kSyncEnd);
    want[n] = expected_f_frame(window);
    if (k.want != 1 && want[n] != k.want)
      bench.fail(k.name + ": the written-out formula gives " + std::to_string(want[n]));
    bench.noise(script[c], c, 70, k.offset, k.estimate);
  }
  Outcome out;
  bench.run("frame_frequency", script, 320, 60, out);
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (got.size() != 1) {
      bench.fail(cases[n].name + ": delivered " + std::to_string(got.size()) + " frames");
      continue;
    }
    bench.check_frame(c, got[0], frames[n], cases[n].offset);
    if (got[0].open.frequency != want[n])
      bench.fail(cases[n].name + ": frequency " + std::to_string(got[0].open.frequency) + ", f_frame is " +
                 std::to_string(want[n]));
    bench.check_events(c, out.events[c], {kLock, kRelease});
  }
  std::printf("frame_frequency: %zu cases\n", cases.size());
}

// Payload k_sym against f_frame 3700 while the estimate moves between branches, including differences of exactly
// 4096 (rounded up) and 4095. The expected bits follow the correction rule, so a symbol decided on the wrong side
// of that limit stays wrong.
void test_payload_k_sym(Bench &bench) {
  bench.begin("payload_k_sym");
  const int f_frame = 3700;
  const std::vector<std::pair<int, int>> moves = {
      {0, -4447}, {20, 3745}, {40, f_frame - 4096}, {60, f_frame - 4095}, {80, f_frame + kSector},
      {100, f_frame + 4096}, {120, f_frame + 4097}, {140, -4447}, {160, 3745 - 3 * kSector}};
  std::deque<Item> script[kChannels];
  const int c = 0;
  const Frame f = bench.make_frame(70);
  script[c].push_back({bench.burst_start(c, 0)});
  bench.noise(script[c], c, 5, 3745, -4447);
  std::vector<int> want;
  std::vector<int> want_reliability;
  int estimate = -4447;
  int moved = 0;
  int weak_moved = 0;
  for (size_t j = 0; j < f.sectors.size(); j++) {
    FsDecision d;
    if (j >= size_t(kRampSymbols) && j < size_t(kSyncEnd)) {
      const int i = int(j) - kRampSymbols;
      d = bench.placed(c, f.sectors[j], 64 * (i < 13 ? 58 : 57), 0, -4447);
    } else if (int(j) <= kLockSymbol) {
      d = bench.placed(c, f.sectors[j], 3745, 0, -4447);
    } else {
      const int p = int(j) - kFirstPayload;
      for (const auto &move : moves)
        if (p == move.first) estimate = move.second;
      moved += estimate != -4447;
      d = bench.placed(c, f.sectors[j], 3745, 0, estimate);
      const int k_sym = ((f_frame - estimate + 4096) & 0xFFFF) >> 13;
      const int bits = remap_bits(d.bits, k_sym);
      for (int b = 2; b >= 0; b--) want.push_back((bits >> b) & 1);
      // the weak bit of the final sector on the decision's side, whatever k_sym was
      const int o = (d.diff_phase - d.frequency + 4096) & 0x1FFF;
      const int e = o >= 4096 ? 8192 - o : o;
      const int neighbour = (kGrayToSector[bits] + (o >= 4096 ? 1 : 7)) & 7;
      const int weak = bits ^ kSectorToGray[neighbour];
      for (int b = 2; b >= 0; b--) want_reliability.push_back((weak >> b & 1) ? std::min(15, e / 256) : 15);
      if (k_sym != 0 && e < 15 * 256) weak_moved++;
    }
    if (int(j) == kLockSymbol) {
      // its b1 b2 from the header decision against f_frame
      const int c_lock = (64 * (((d.diff_phase + 32) >> 6) & 1023) - f_frame) & 0xFFFF;
      const int sector = ((c_lock + 4096) & 0xFFFF) >> 13;
      want.push_back((kSectorToGray[sector] >> 1) & 1);
      want.push_back(kSectorToGray[sector] & 1);
      const int o = (c_lock + 4096) & 0x1FFF;
      const int e = o >= 4096 ? 8192 - o : o;
      const int weak = kSectorToGray[sector] ^ kSectorToGray[(sector + (o >= 4096 ? 1 : 7)) & 7];
      want_reliability.push_back((weak & 2) ? std::min(15, e / 256) : 15);
      want_reliability.push_back((weak & 1) ? std::min(15, e / 256) : 15);
    }
    script[c].push_back({d});
  }
  bench.noise(script[c], c, 70, 3745, estimate);
  want.resize(f.payload.size());
  want_reliability.resize(f.payload.size());
  int differs = 0;
  for (size_t b = 0; b < want.size(); b++) differs += want[b] != f.payload[b];

  Outcome out;
  bench.run("payload_k_sym", script, 320, 60, out);
  const std::vector<Assembled> got = assemble(out.tokens[c]);
  if (got.size() != 1) {
    bench.fail("payload_k_sym: delivered " + std::to_string(got.size()) + " frames");
    return;
  }
  if (got[0].open.frequency != f_frame) bench.fail("payload_k_sym: frequency " + std::to_string(got[0].open.frequency));
  if (got[0].bits != want) {
    size_t first = 0;
    while (first < std::min(got[0].bits.size(), want.size()) && got[0].bits[first] == want[first]) first++;
    bench.fail("payload_k_sym: payload differs from the correction rule from bit " + std::to_string(first));
  }
  if (differs == 0 || differs > 3 * 20) bench.fail("payload_k_sym: the 4095 move was meant to leave symbols wrong");
  if (got[0].reliability != want_reliability) {
    size_t first = 0;
    while (first < std::min(got[0].reliability.size(), want_reliability.size()) &&
           got[0].reliability[first] == want_reliability[first])
      first++;
    bench.fail("payload_k_sym: reliabilities differ from the rule from bit " + std::to_string(first));
  }
  if (weak_moved == 0) bench.fail("payload_k_sym: no symbol below margin 15 behind a move");
  std::printf("payload_k_sym: %d payload symbols behind a move, %d bits left wrong by the rounding limit, %d "
              "symbols below margin 15 behind a move\n", moved, differs, weak_moved);
}

// A false candidate three symbols ahead of the sync word, whose header fails, while the true candidate waits in
// the queue and locks. The three ramp symbols are picked to make that early window correlate.
void test_false_candidate(Bench &bench) {
  bench.begin("false_candidate");
  int ramp[3] = {0, 0, 0};
  double best = -1;
  auto correlation = [](const std::vector<int> &diffs, int end) {
    double x = 0, y = 0;
    for (int i = 0; i < 16; i++) {
      const int d = end - 15 + i >= 0 ? diffs[end - 15 + i] : 0;
      x += std::cos((d - kSyncWord[i]) * M_PI / 4);
      y += std::sin((d - kSyncWord[i]) * M_PI / 4);
    }
    return std::sqrt(x * x + y * y);
  };
  for (int choice = 0; choice < 512; choice++) {
    std::vector<int> diffs(10, 0);
    for (int r = 0; r < 3; r++) diffs.push_back((choice >> (3 * r)) & 7);
    for (int i = 0; i < 16; i++) diffs.push_back(kSyncWord[i]);
    const int peak = int(diffs.size()) - 1;
    const double early = correlation(diffs, peak - 3);
    double others = 0;
    for (int w = peak - 15; w <= peak - 4; w++) others = std::max(others, correlation(diffs, w));
    if (early > best && others < early - 0.7) {
      best = early;
      for (int r = 0; r < 3; r++) ramp[r] = (choice >> (3 * r)) & 7;
    }
  }
  const int threshold = int(std::floor(32.0 * (best - 0.3)));

  std::deque<Item> script[kChannels];
  std::vector<Frame> frames;
  const int offset = 1280;
  int redrawn = 0;
  for (int c = 0; c < 6; c++) {
    // The false candidate is not strong, so its header passes only when its CRC holds as decided, and such a
    // frame is drawn again
    Frame f;
    std::vector<FsDecision> sent;
    for (int attempt = 0; attempt < 10; attempt++) {
      f = bench.make_frame(bench.uniform(5, 40));
      f.sectors[0] = 0;
      for (int r = 0; r < 3; r++) f.sectors[1 + r] = ramp[r];
      sent.clear();
      for (int s : f.sectors) sent.push_back(bench.placed(c, s, offset, 0, offset));
      if (!expect_after(sent, kSyncEnd - 4).lock && expect_after(sent, kSyncEnd - 1).lock) break;
      redrawn++;
    }
    frames.push_back(f);
    script[c].push_back({bench.burst_start(c, 0)});
    for (int n = 0; n < 10; n++) script[c].push_back({bench.placed(c, 0, offset, 0, offset)});
    for (size_t j = 0; j < sent.size(); j++) {
      // the false candidate ends on sync symbol 12 and is checked 14 decisions later
      const int mark = int(j) == kSyncEnd - 4 + 14 ? kQueueBefore : kNoMark;
      script[c].push_back({sent[j], mark});
    }
    bench.noise(script[c], c, 70, offset, offset);
  }
  Outcome out;
  bench.run("false_candidate", script, threshold, 60, out);
  for (int c = 0; c < 6; c++) {
    // the low threshold lets the noise after the frame make candidates, which may lock on their own
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (got.empty()) {
      bench.fail("false_candidate: channel " + std::to_string(c) + " delivered no frame");
      continue;
    }
    bench.check_frame(c, got[0], frames[c], offset);
    if (out.queued_at_mark[c].size() != 1 || out.queued_at_mark[c][0] < 2)
      bench.fail("false_candidate: channel " + std::to_string(c) + " did not hold the true candidate behind the false one");
    // candidates behind the true one may overflow the queue first
    std::vector<int> events;
    for (int e : out.events[c])
      if (e != kOverflow) events.push_back(e);
    const auto lock = std::find(events.begin(), events.end(), kLock);
    if (events.empty() || events[0] != kCrcFailure || lock == events.end() ||
        std::count(events.begin(), lock, kCrcFailure) != lock - events.begin()) {
      std::string text;
      for (int e : events) text += " " + std::to_string(e);
      for (const auto &h : out.checks[c])
        text += ", check passing " + std::to_string(h.passing) + " length " + std::to_string(h.length) +
                " flipped " + std::to_string(h.flipped[0]) + " " + std::to_string(h.flipped[1]);
      bench.fail("false_candidate: channel " + std::to_string(c) + " does not fail the early header before the lock:" +
                 text);
    }
  }
  std::printf("false_candidate: early window |C| = %.3f, threshold %d, %d frames drawn again\n", best, threshold,
              redrawn);
}


// Threshold 0: every decision is a candidate, so the queue takes the candidates of decisions 16 to 19, and each
// of their checks 14 decisions later frees the place of one more. The checks come in runs of four back to back,
// with decisions ahead popping the queue, until the true sync word, placed in such a run, locks.
void test_back_to_back_checks(Bench &bench) {
  bench.begin("back_to_back_checks");
  std::deque<Item> script[kChannels];
  std::vector<Frame> frames;
  const int offset = -1920;
  int redrawn = 0;
  int checked = 0;
  for (int c = 0; c < 8; c++) {
    Frame f;
    std::vector<FsDecision> sent;
    const int lead = 38 + 14 * bench.uniform(0, 1) + bench.uniform(0, 3);
    for (int attempt = 0; attempt < 20; attempt++) {
      f = bench.make_frame(bench.uniform(5, 60));
      sent.assign(1, bench.burst_start(c, 0));
      for (int n = 0; n < lead; n++) sent.push_back(bench.placed(c, bench.uniform(0, 7), offset, 0, offset));
      for (int sector : f.sectors) sent.push_back(bench.placed(c, sector, offset, 0, offset));
      // no queued candidate ahead of the true one may pass
      const int true_end = lead + kSyncEnd;
      bool early_lock = false;
      for (int k = 16; k < true_end; k++)
        if ((k - 16) % 14 < 4 && expect_after(sent, k).lock) early_lock = true;
      if (!early_lock && expect_after(sent, true_end).lock) break;
      redrawn++;
    }
    checked += 4 * ((lead + kSyncEnd - 16) / 14) + (lead + kSyncEnd - 16) % 14;
    frames.push_back(f);
    for (size_t k = 0; k < sent.size(); k++) script[c].push_back({sent[k]});
    bench.noise(script[c], c, 70, offset, offset);
  }
  Outcome out;
  bench.run("back_to_back_checks", script, 0, 255, out);
  for (int c = 0; c < 8; c++) {
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (got.empty()) {
      bench.fail("back_to_back_checks: channel " + std::to_string(c) + " delivered no frame");
      continue;
    }
    bench.check_frame(c, got[0], frames[c], offset);
    const auto lock = std::find(out.events[c].begin(), out.events[c].end(), kLock);
    if (std::count(out.events[c].begin(), lock, kCrcFailure) < 8)
      bench.fail("back_to_back_checks: channel " + std::to_string(c) + " failed too few checks before the lock");
  }
  std::printf("back_to_back_checks: about %d checks ahead of the locks, %d streams drawn again\n", checked, redrawn);
}

// o_header_due with every symbol a candidate (threshold 0). The queue takes
// decisions 16 to 19, 30 to 33 and so on after a burst start, each checked 14
// later, so the bit stays up over the failed checks of 30 to 32 (the next one
// due one later) and the check of 33 clears it. Channels 0 to 3 then lock on
// a frame. Channels 4 to 7 take a burst start while the bit is up, as decision
// 29 or 30, and lock on a frame of the new stream.
void test_header_due(Bench &bench) {
  bench.begin("header_due");
  const int offset = 2560;
  std::deque<Item> script[kChannels];
  std::vector<Frame> frames;
  int redrawn = 0;
  // A burst start, lead random symbols and a frame, drawn again while a
  // queued candidate ahead of the frame's own would pass
  auto draw = [&](int c, int lead, Frame &f) {
    std::vector<FsDecision> sent;
    for (int attempt = 0; attempt < 20; attempt++) {
      f = bench.make_frame(bench.uniform(5, 40));
      sent.assign(1, bench.burst_start(c, 0));
      for (int n = 0; n < lead; n++) sent.push_back(bench.placed(c, bench.uniform(0, 7), offset, 0, offset));
      for (int sector : f.sectors) sent.push_back(bench.placed(c, sector, offset, 0, offset));
      const int true_end = lead + kSyncEnd;
      bool early_lock = false;
      for (int k = 16; k < true_end; k++)
        if ((k - 16) % 14 < 4 && expect_after(sent, k).lock) early_lock = true;
      if (!early_lock && expect_after(sent, true_end).lock) break;
      redrawn++;
    }
    return sent;
  };
  for (int c = 0; c < 8; c++) {
    if (c >= 4) {
      script[c].push_back({bench.burst_start(c, 0)});
      for (int n = 0; n < 28 + c % 2; n++)
        script[c].push_back({bench.placed(c, bench.uniform(0, 7), offset, 0, offset)});
    }
    Frame f;
    const std::vector<FsDecision> sent = draw(c, 38 + 14 * (c % 2) + c % 4, f);
    frames.push_back(f);
    for (const FsDecision &d : sent) script[c].push_back({d});
    bench.noise(script[c], c, 20, offset, offset);
  }
  Outcome out;
  bench.run("header_due", script, 0, 255, out);

  for (int c = 0; c < 8; c++) {
    const std::string where = "header_due: channel " + std::to_string(c);
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (got.empty()) {
      bench.fail(where + " delivered no frame");
    } else {
      bench.check_frame(c, got[0], frames[c], offset);
    }
    int held = 0;
    int cleared_by_failure = 0;
    int cleared_by_lock = 0;
    int cleared_by_burst_start = 0;
    for (size_t n = 0; n < out.due[c].size(); n++) {
      const DueStep &step = out.due[c][n];
      if (!step.before) continue;
      held += step.crc_failure && step.after;
      cleared_by_failure += step.crc_failure && !step.after;
      cleared_by_lock += step.lock && !step.after;
      cleared_by_burst_start += step.burst_start && !step.after;
    }
    if (held == 0) bench.fail(where + ": the bit never stayed up over a failed check");
    if (cleared_by_failure == 0) bench.fail(where + ": no failed check cleared the bit");
    if (cleared_by_lock != 1) bench.fail(where + ": the lock did not clear the bit");
    if ((cleared_by_burst_start == 1) != (c >= 4))
      bench.fail(where + ": " + std::to_string(cleared_by_burst_start) + " burst starts cleared the bit");
  }
  std::printf("header_due: 8 channels, %d streams drawn again\n", redrawn);
}

// Second choices only for a strong candidate. The sync symbols are turned by whole correlator directions (1,024
// units) at offset 0, with turns that sum to zero so that f_frame stays 0, and m follows from the tables.
void test_strong_gate(Bench &bench) {
  bench.begin("strong_gate");
  const std::array<int, 16> no_turn{};
  const std::array<int, 16> weak_turn = {0, 18, 0, 0, 0, 0, -18, 0, 0, 18, 0, 0, 0, 0, -18, 0};
  const std::array<int, 16> limit_turn = {0, 16, 0, 0, 0, 0, -16, 0, 0, 16, 0, 0, 0, 0, -16, 0};
  // m = 16 * 384 * 384 - 1 is 3 mod 4 and no sum of two squares, so the nearest m tried below is 2,359,250
  const std::array<int, 16> below_turn = {-24, 0, 0, -5, 0, 0, 0, -4, 0, 0, 16, 0, 0, 17, 0, 0};
  struct GateCase {
    std::string name;
    std::array<int, 16> turn;
    bool one_wrong;
    int64_t magnitude;  // 0 when only the side of the limit matters
    bool strong;
    bool lock;
  };
  const std::vector<GateCase> cases = {
      {"weak candidate, one wrong header symbol", weak_turn, true, 0, false, false},
      {"clean sync word, one wrong header symbol", no_turn, true, 4194304, true, true},
      {"weak candidate, clean header", weak_turn, false, 0, false, true},
      {"m exactly 16 * 384 * 384, one wrong header symbol", limit_turn, true, kStrongMagnitude, true, true},
      {"m 46 below the limit, one wrong header symbol", below_turn, true, kStrongMagnitude - 46, false, false},
  };

  // one frame for every case, drawn until its single error is the only passing pattern
  Frame frame;
  int wrong_symbol = 0;
  std::vector<FsDecision> header_wrong, header_clean;
  for (int attempt = 0; attempt < 50; attempt++) {
    frame = bench.make_frame(bench.uniform(20, 120));
    wrong_symbol = bench.uniform(0, 12);
    header_wrong.clear();
    header_clean.clear();
    int sector[14], distance[14];
    bool up[14];
    for (int m = 0; m < 14; m++) {
      const int truth = frame.sectors[kSyncEnd + m];
      const int place = 64 * (m % 5 - 2);
      header_clean.push_back(bench.placed(0, truth, place, 0, 0));
      const bool wrong = m == wrong_symbol;
      sector[m] = wrong ? (truth + 1) & 7 : truth;
      up[m] = wrong ? false : place >= 0;
      // places are whole 64-unit steps, so the 10-bit phase keeps them
      distance[m] = wrong ? 192 : 4096 - std::abs(place);
      header_wrong.push_back(wrong ? bench.placed(0, truth + 1, -(4096 - 192), 0, 0) : header_clean.back());
    }
    const HeaderExpect strong = expect_header(sector, up, distance, true);
    const HeaderExpect weak = expect_header(sector, up, distance, false);
    if (strong.lock && strong.passing == 1 && !weak.lock) break;
    if (attempt == 49) bench.fail("no frame whose single error is the only passing pattern");
  }

  std::deque<Item> script[kChannels];
  std::vector<int64_t> want_magnitude(cases.size());
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const GateCase &k = cases[n];
    script[c].push_back({bench.burst_start(c, bench.uniform(-32768, 32767))});
    bench.noise(script[c], c, bench.uniform(3, 8), 0, 0);
    std::vector<FsDecision> sync;
    for (int j = 0; j < kSyncEnd; j++) {
      const int i = j - kRampSymbols;
      FsDecision d = bench.placed(c, frame.sectors[j], i >= 0 ? 1024 * k.turn[i] : 0, 0, 0);
      if (i >= 0) sync.push_back(d);
      script[c].push_back({d, i == 15 ? kMagnitudeAfter : kNoMark});
    }
    want_magnitude[n] = expected_magnitude(sync);
    if (expected_f_frame(sync) != 0) bench.fail(k.name + ": the turns move f_frame");
    if (k.magnitude != 0 && want_magnitude[n] != k.magnitude)
      bench.fail(k.name + ": m is " + std::to_string(want_magnitude[n]));
    if ((want_magnitude[n] >= kStrongMagnitude) != k.strong || want_magnitude[n] < 16 * 320 * 320)
      bench.fail(k.name + ": m " + std::to_string(want_magnitude[n]) + " is not on the intended side");
    for (int m = 0; m < 14; m++) {
      FsDecision d = k.one_wrong ? header_wrong[m] : header_clean[m];
      d.channel = c;
      script[c].push_back({d});
    }
    for (size_t j = kFirstPayload; j < frame.sectors.size(); j++)
      script[c].push_back({bench.detect(c, frame.sectors[j], 0, 0)});
    bench.noise(script[c], c, 70, 0, 0);
  }

  Outcome out;
  bench.run("strong_gate", script, 320, 60, out);
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const GateCase &k = cases[n];
    if (out.magnitude_at_mark[c].size() != 1 || out.magnitude_at_mark[c][0] != want_magnitude[n])
      bench.fail(k.name + ": the reference's m differs from the tables");
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (k.lock) {
      if (got.size() != 1) {
        bench.fail(k.name + ": delivered " + std::to_string(got.size()) + " frames");
        continue;
      }
      bench.check_frame(c, got[0], frame, 0);
      if (got[0].open.frequency != 0) bench.fail(k.name + ": frequency " + std::to_string(got[0].open.frequency));
      bench.check_events(c, out.events[c], {kLock, kRelease});
    } else {
      if (!got.empty()) bench.fail(k.name + ": locked");
      if (out.events[c].empty() || out.events[c][0] != kCrcFailure)
        bench.fail(k.name + ": the first event is not a failed header check");
      bool gated = false;
      for (const auto &h : out.checks[c]) gated |= h.passing == 1 && !h.strong && !h.crc_pass;
      if (!gated) bench.fail(k.name + ": the reference did not refuse a passing pattern of a weak candidate");
    }
  }
  std::printf("strong_gate: %zu cases, m", cases.size());
  for (int64_t m : want_magnitude) std::printf(" %lld", (long long)m);
  std::printf("\n");
}

// A burst start with `lead` noise symbols ahead of the frame (a negative lead cuts the front of the ramp), so that
// the last sync symbol is decision `sync_end` after the burst start. Every phase lies on its sector turned by
// `offset`. The noise is drawn again until no window ahead of the sync word is a candidate, so the true
// candidate's check is the first of the burst.
std::vector<FsDecision> clean_burst(Bench &bench, int channel, const Frame &f, int sync_end, int offset,
                                    int threshold) {
  const int lead = sync_end - kSyncEnd;
  std::vector<FsDecision> sent;
  for (int attempt = 0; attempt < 100; attempt++) {
    sent.assign(1, bench.burst_start(channel, 0));
    for (int n = 0; n < lead; n++) sent.push_back(bench.placed(channel, bench.uniform(0, 7), 0, offset, offset));
    for (size_t j = std::max(0, -lead); j < f.sectors.size(); j++)
      sent.push_back(bench.placed(channel, f.sectors[j], 0, offset, offset));
    bool early = false;
    for (int k = 16; k < sync_end; k++) {
      const std::vector<FsDecision> window(sent.begin() + k - 15, sent.begin() + k + 1);
      early |= expected_magnitude(window) >= 16 * int64_t(threshold) * threshold;
    }
    if (!early && expect_after(sent, sync_end).lock) return sent;
  }
  bench.fail("no burst without an early candidate");
  return sent;
}

// Noise after a burst start with no window that is a candidate
std::vector<FsDecision> quiet_noise(Bench &bench, int channel, int count, int offset, int threshold) {
  std::vector<FsDecision> noise;
  for (int attempt = 0; attempt < 100; attempt++) {
    noise.clear();
    for (int n = 0; n < count; n++) noise.push_back(bench.placed(channel, bench.uniform(0, 7), 0, offset, offset));
    bool candidate = false;
    for (int k = 15; k < count; k++) {
      const std::vector<FsDecision> window(noise.begin() + k - 15, noise.begin() + k + 1);
      candidate |= expected_magnitude(window) >= 16 * int64_t(threshold) * threshold;
    }
    if (!candidate) return noise;
  }
  bench.fail("no quiet noise drawn");
  return noise;
}

std::string kinds(const std::vector<Token> &tokens) {
  std::string text;
  for (const Token &t : tokens) text += " " + std::to_string(t.kind) + "/" + std::to_string(t.bit_count);
  return text.empty() ? " none" : text;
}

std::string listed(const std::vector<int> &events) {
  std::string text;
  for (int e : events) text += " " + std::to_string(e);
  return text.empty() ? " none" : text;
}

// Tokens and events of a channel up to a cycle
struct Before {
  std::vector<Token> tokens;
  std::vector<int> events;
};

Before before_cycle(const Timed &out, int channel, uint64_t cycle) {
  Before b;
  for (size_t n = 0; n < out.tokens[channel].size(); n++)
    if (out.token_cycles[channel][n] < cycle) b.tokens.push_back(out.tokens[channel][n]);
  for (size_t n = 0; n < out.events[channel].size(); n++)
    if (out.event_cycles[channel][n] < cycle) b.events.push_back(out.events[channel][n]);
  return b;
}

bool is_token(const Token &t, int kind, int bit_count) { return t.kind == kind && t.bit_count == bit_count; }

// A channel disabled around the cycle in which its lock decision is in the control stage, 8 cycles after the
// decision is taken. A disable up to that cycle drops the decision, so the channel neither opens nor aborts. A
// later one lets the lock and the payload decisions ahead of the disable through, and then aborts. The channel
// is enabled again 40 cycles later and its next burst must lock as usual.
void test_disable_at_lock(Bench &bench) {
  bench.begin("disable_at_lock");
  const int offset = 1280;
  for (int shift = -3; shift <= 3; shift++) {
    const int c = 2 * (shift + 3) + 1;
    const std::string name = "disable_at_lock " + std::to_string(shift);
    const Frame f = bench.make_frame(bench.uniform(30, 60));
    const int lead = bench.uniform(3, 8);
    const std::vector<FsDecision> sent = clean_burst(bench, c, f, lead + kSyncEnd, offset, 320);
    const int lock = 1 + lead + kLockSymbol;

    // The burst back to back up to 4 payload decisions after the lock, one decision a cycle
    Timeline line;
    const uint64_t start = 20;
    for (int n = 0; n <= lock + 4; n++) line.offer(start + n, sent[n]);
    const uint64_t taken = start + lock;
    const uint64_t control = taken + 8;
    const uint64_t disable = control + shift;
    const uint64_t enable = disable + 40;
    line.enables = {{disable, uint16_t(~(1u << c))}, {enable, 0xFFFF}};
    const Frame again = bench.make_frame(bench.uniform(5, 20));
    const std::vector<FsDecision> next = clean_burst(bench, c, again, bench.uniform(3, 8) + kSyncEnd, offset, 320);
    for (size_t n = 0; n < next.size(); n++) line.offer(enable + 20 + n, next[n]);
    line.length = enable + 20 + next.size() + 100;

    Timed out;
    bench.run_timed(name, line, 320, 60, out);
    if (out.taken[lock] != taken || out.control[lock] != control)
      bench.fail(name + ": the lock decision was taken in cycle " + std::to_string(out.taken[lock]) +
                 " and in the control stage in cycle " + std::to_string(out.control[lock]) + ", planned " +
                 std::to_string(taken) + " and " + std::to_string(control));

    const Before first = before_cycle(out, c, enable);
    bool open_seen = false;
    bool open_after_disable = false;
    for (uint64_t cycle = start; cycle < enable; cycle++) {
      const bool open = out.frame_open[cycle] >> c & 1;
      open_seen |= open;
      open_after_disable |= open && cycle > disable;
    }
    if (shift <= 0) {
      if (!first.tokens.empty()) bench.fail(name + ": tokens" + kinds(first.tokens) + " from a dropped lock");
      if (!first.events.empty()) bench.fail(name + ": events" + listed(first.events) + " from a dropped lock");
      if (open_seen) bench.fail(name + ": o_frame_open rose for a dropped lock");
    } else {
      // open, the lock's two bits, one token per payload decision ahead of the disable, then the abort
      const std::vector<Token> &t = first.tokens;
      bool shape = int(t.size()) == shift + 2 && is_token(t[0], kOpen, 0) && is_token(t[1], kBits, 2) &&
                   t.back().kind == kAbort;
      for (int n = 2; shape && n < shift + 1; n++) shape = is_token(t[n], kBits, 3) && !t[n].last;
      if (!shape) bench.fail(name + ": tokens" + kinds(t));
      if (!t.empty() && t[0].kind == kOpen &&
          (t[0].length != f.length || t[0].frame_type != f.frame_type || t[0].frame_sequence != f.frame_sequence))
        bench.fail(name + ": header fields differ from the transmitted frame");
      if (!t.empty() && out.token_cycles[c][0] != taken + 9)
        bench.fail(name + ": FRAME_OPEN left in cycle " + std::to_string(out.token_cycles[c][0]) + ", 9 after " +
                   std::to_string(taken));
      if (first.events != std::vector<int>{kLock, kAborted}) bench.fail(name + ": events" + listed(first.events));
      const uint64_t pulse = out.event_cycle(c, kAborted);
      if (pulse < disable + 1 || pulse > disable + 2)
        bench.fail(name + ": o_aborted_frame in cycle " + std::to_string(pulse) + ", disabled in " +
                   std::to_string(disable));
      if (!open_seen || open_after_disable) bench.fail(name + ": o_frame_open does not rise and fall at the disable");
    }

    // The next burst after the enable
    std::vector<Token> later(out.tokens[c].begin() + first.tokens.size(), out.tokens[c].end());
    std::vector<int> later_events(out.events[c].begin() + first.events.size(), out.events[c].end());
    const std::vector<Assembled> got = assemble(later);
    if (got.size() != 1) {
      bench.fail(name + ": delivered " + std::to_string(got.size()) + " frames after the enable");
    } else {
      bench.check_frame(c, got[0], again, offset);
    }
    if (later_events != std::vector<int>{kLock, kRelease})
      bench.fail(name + ": events after the enable" + listed(later_events));
    std::printf("%s: lock decision in the control stage in cycle %llu, disabled in %llu, %zu tokens before the "
                "enable, aborted in %llu\n", name.c_str(), (unsigned long long)control, (unsigned long long)disable,
                first.tokens.size(), (unsigned long long)out.event_cycle(c, kAborted));
  }
}

// The same sweep with the output queue stalled. With i_ready low, two payload tokens of channel b and the two
// tokens of a's lock fill the queue, so an abort of a's new frame waits until i_ready returns and a token leaves.
// Until then the pipeline holds, and a's decisions behind the lock reach the control stage only after the disable.
void test_disable_stalled(Bench &bench) {
  bench.begin("disable_stalled");
  const int offset = -1920;
  for (int shift = -3; shift <= 3; shift++) {
    const int a = 15 - (shift + 3);
    const int b = shift + 3;
    const std::string name = "disable_stalled " + std::to_string(shift);
    const Frame fa = bench.make_frame(bench.uniform(40, 80));
    const Frame fb = bench.make_frame(30);
    const int lead_a = bench.uniform(3, 8);
    const int lead_b = bench.uniform(3, 8);
    const std::vector<FsDecision> sa = clean_burst(bench, a, fa, lead_a + kSyncEnd, offset, 320);
    const std::vector<FsDecision> sb = clean_burst(bench, b, fb, lead_b + kSyncEnd, offset, 320);
    const int lock_a = 1 + lead_a + kLockSymbol;
    const int lock_b = 1 + lead_b + kLockSymbol;

    // b locks and a's header waits one symbol short, then the queue drains
    Timeline line;
    uint64_t cycle = 20;
    size_t next_b = 0;
    for (; int(next_b) <= lock_b + 6; next_b++) line.offer(cycle++, sb[next_b]);
    for (int n = 0; n < lock_a; n++) line.offer(cycle++, sa[n]);
    const uint64_t stall = cycle + 30;
    const uint64_t release = stall + 40;
    line.offer(stall, sb[next_b++]);
    line.offer(stall + 1, sb[next_b++]);
    const size_t lock_offer = line.offers.size();
    for (int n = 0; n <= 3; n++) line.offer(stall + 2 + n, sa[lock_a + n]);
    while (next_b < sb.size()) line.offer(stall + 6, sb[next_b++]);
    const uint64_t control = stall + 10;
    const uint64_t disable = control + shift;
    line.ready = {{stall, false}, {release, true}};
    line.enables = {{disable, uint16_t(~(1u << a))}};
    line.length = release + sb.size() + 200;

    Timed out;
    bench.run_timed(name, line, 320, 60, out);
    if (out.control[lock_offer] != control)
      bench.fail(name + ": the lock decision was in the control stage in cycle " +
                 std::to_string(out.control[lock_offer]) + ", planned " + std::to_string(control));

    if (shift <= 0) {
      if (!out.tokens[a].empty()) bench.fail(name + ": tokens" + kinds(out.tokens[a]) + " from a dropped lock");
      if (!out.events[a].empty()) bench.fail(name + ": events" + listed(out.events[a]) + " from a dropped lock");
    } else {
      const size_t occupied = out.pushed_before[disable] - out.popped_before[disable];
      if (occupied != 4 || out.ready_out[disable])
        bench.fail(name + ": " + std::to_string(occupied) + " tokens queued at the disable, the case needs a full "
                   "queue");
      const std::vector<Token> &t = out.tokens[a];
      if (t.size() != 3 || !is_token(t[0], kOpen, 0) || !is_token(t[1], kBits, 2) || t[2].kind != kAbort)
        bench.fail(name + ": tokens" + kinds(t));
      if (out.events[a] != std::vector<int>{kLock, kAborted}) bench.fail(name + ": events" + listed(out.events[a]));
      const uint64_t pulse = out.event_cycle(a, kAborted);
      // two tokens must leave before the queue holds at most two, and the pulse follows the push
      if (pulse < release + 2 || pulse > release + 3)
        bench.fail(name + ": o_aborted_frame in cycle " + std::to_string(pulse) + ", the queue moves again in " +
                   std::to_string(release));
      // the abort is the first token pushed after the disable, behind the four that filled the queue
      const size_t place = out.pushed_before[disable];
      if (place >= out.all_tokens.size() || out.all_tokens[place].kind != kAbort ||
          out.all_tokens[place].channel != a)
        bench.fail(name + ": the abort is not the token after the four queued at the disable");
    }
    const std::vector<Assembled> got = assemble(out.tokens[b]);
    if (got.size() != 1) {
      bench.fail(name + ": channel " + std::to_string(b) + " delivered " + std::to_string(got.size()) + " frames");
    } else {
      bench.check_frame(b, got[0], fb, offset);
    }
    if (out.events[b] != std::vector<int>{kLock, kRelease})
      bench.fail(name + ": events of channel " + std::to_string(b) + listed(out.events[b]));
    std::printf("%s: lock decision in the control stage in cycle %llu, disabled in %llu, queue moves in %llu, "
                "aborted in %llu\n", name.c_str(), (unsigned long long)control, (unsigned long long)disable,
                (unsigned long long)release, (unsigned long long)out.event_cycle(a, kAborted));
  }
}

// Two channels with open frames disabled in one cycle while their payload decisions alternate back to back. Each
// abort is pushed in a cycle of its own and counted. In the stalled run the queue holds 3 tokens at the disable,
// so both aborts wait until a token leaves and the queue holds at most two.
void test_disable_two_channels(Bench &bench) {
  bench.begin("disable_two_channels");
  const int offset = 3200;
  for (int run = 0; run < 5; run++) {
    const bool stalled = run == 4;
    const int a = 2 + run;
    const int b = 12 - run;
    const std::string name = stalled ? "disable_two_channels stalled" : "disable_two_channels " + std::to_string(run);
    const Frame fa = bench.make_frame(bench.uniform(40, 80));
    const Frame fb = bench.make_frame(bench.uniform(40, 80));
    const int lead_a = bench.uniform(3, 8);
    const int lead_b = bench.uniform(3, 8);
    const std::vector<FsDecision> sa = clean_burst(bench, a, fa, lead_a + kSyncEnd, offset, 320);
    const std::vector<FsDecision> sb = clean_burst(bench, b, fb, lead_b + kSyncEnd, offset, 320);
    const int lock_a = 1 + lead_a + kLockSymbol;
    const int lock_b = 1 + lead_b + kLockSymbol;

    Timeline line;
    uint64_t cycle = 20;
    for (int n = 0; n <= lock_a + 2; n++) line.offer(cycle++, sa[n]);
    for (int n = 0; n <= lock_b + 2; n++) line.offer(cycle++, sb[n]);
    const uint64_t start = cycle + 20;
    for (int n = 0; n < 8; n++) {
      line.offer(start + 2 * n, sa[lock_a + 3 + n]);
      line.offer(start + 2 * n + 1, sb[lock_b + 3 + n]);
    }
    const uint64_t disable = stalled ? start + 25 : start + 13 + run;
    const uint64_t release = start + 50;
    if (stalled) line.ready = {{start, false}, {release, true}};
    line.enables = {{disable, uint16_t(~((1u << a) | (1u << b)))}};
    line.length = release + 100;

    Timed out;
    bench.run_timed(name, line, 320, 60, out);
    uint64_t pulses[2] = {};
    for (int k = 0; k < 2; k++) {
      const int c = k ? b : a;
      const std::vector<Token> &t = out.tokens[c];
      bool shape = t.size() >= 3 && is_token(t[0], kOpen, 0) && is_token(t[1], kBits, 2) && t.back().kind == kAbort;
      for (size_t n = 2; shape && n + 1 < t.size(); n++) shape = is_token(t[n], kBits, 3);
      if (!shape) bench.fail(name + ": channel " + std::to_string(c) + " tokens" + kinds(t));
      if (out.events[c] != std::vector<int>{kLock, kAborted})
        bench.fail(name + ": channel " + std::to_string(c) + " events" + listed(out.events[c]));
      pulses[k] = out.event_cycle(c, kAborted);
      for (uint64_t n = disable + 1; n < line.length; n++)
        if (out.frame_open[n] >> c & 1) {
          bench.fail(name + ": o_frame_open of channel " + std::to_string(c) + " high after the disable");
          break;
        }
    }
    if (pulses[0] == pulses[1]) bench.fail(name + ": both aborts counted in one cycle");
    const uint64_t early = std::min(pulses[0], pulses[1]);
    const uint64_t late = std::max(pulses[0], pulses[1]);
    if (!stalled) {
      if (early < disable + 1 || early > disable + 2 || late != early + 1)
        bench.fail(name + ": aborts counted in cycles " + std::to_string(early) + " and " + std::to_string(late) +
                   ", disabled in " + std::to_string(disable));
    } else {
      const size_t occupied = out.pushed_before[disable] - out.popped_before[disable];
      if (occupied != 3 || out.ready_out[disable])
        bench.fail(name + ": " + std::to_string(occupied) + " tokens queued at the disable, the case needs 3");
      if (early < release + 1 || early > release + 2)
        bench.fail(name + ": the first abort counted in cycle " + std::to_string(early) + ", disabled in " +
                   std::to_string(disable) + " with three entries taken, the queue moves again in " +
                   std::to_string(release));
      if (late != early + 1)
        bench.fail(name + ": the second abort counted in cycle " + std::to_string(late) + ", the first in " +
                   std::to_string(early));
      const size_t place = out.pushed_before[disable];
      const bool behind = place + 1 < out.all_tokens.size() && out.all_tokens[place].kind == kAbort &&
                          out.all_tokens[place + 1].kind == kAbort &&
                          out.all_tokens[place].channel != out.all_tokens[place + 1].channel;
      if (!behind) bench.fail(name + ": the aborts are not the two tokens after the three queued at the disable");
    }
    std::printf("%s: disabled in cycle %llu, queue moves in %llu, aborts counted in %llu and %llu\n", name.c_str(),
                (unsigned long long)disable, (unsigned long long)(stalled ? release : 0), (unsigned long long)early,
                (unsigned long long)late);
  }
}

// A burst start on the count on which an old candidate is due. The candidate ends on count 2 and is due on count
// 0, which the burst start clears the counter to. The burst start carries the phase of the old header's last
// symbol, so the old header would pass if it were checked. The control channels send the same decisions with a
// plain last header symbol and must lock.
void test_burst_start_on_due_count(Bench &bench) {
  bench.begin("burst_start_on_due_count");
  const int offset = 640;
  struct DueCase {
    int sync_end;
    bool burst_start;
    bool frame_after;
  };
  const std::vector<DueCase> cases = {{18, true, false}, {18, false, false}, {34, true, false},
                                      {34, false, false}, {18, true, true},  {50, true, true}};
  std::deque<Item> script[kChannels];
  std::vector<Frame> frames, after;
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const DueCase &k = cases[n];
    frames.push_back(bench.make_frame(bench.uniform(20, 80)));
    const std::vector<FsDecision> sent = clean_burst(bench, c, frames.back(), k.sync_end, offset, 320);
    const int due = k.sync_end + 14;
    if (k.sync_end % 16 != 2 || due % 16 != 0 || !expect_after(sent, k.sync_end).lock)
      bench.fail("burst_start_on_due_count: case " + std::to_string(c) + " is not built as intended");
    if (!k.burst_start) {
      for (const FsDecision &d : sent) script[c].push_back({d});
      after.push_back(Frame());
      continue;
    }
    for (int j = 0; j < due; j++) script[c].push_back({sent[j]});
    FsDecision restart = sent[due];
    restart.burst_start = true;
    script[c].push_back({restart, kQueueBefore});
    if (k.frame_after) {
      after.push_back(bench.make_frame(bench.uniform(10, 40)));
      const int lead = bench.uniform(3, 8);
      const std::vector<FsDecision> next = clean_burst(bench, c, after.back(), lead + kSyncEnd, offset, 320);
      for (size_t j = 1; j < next.size(); j++) script[c].push_back({next[j]});
    } else {
      after.push_back(Frame());
      for (const FsDecision &d : quiet_noise(bench, c, 70, offset, 320)) script[c].push_back({d});
    }
  }

  Outcome out;
  bench.run("burst_start_on_due_count", script, 320, 60, out);
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const DueCase &k = cases[n];
    const std::string name = "burst_start_on_due_count: channel " + std::to_string(c);
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (!k.burst_start) {
      if (got.size() != 1) {
        bench.fail(name + ": the control delivered " + std::to_string(got.size()) + " frames");
      } else {
        bench.check_frame(c, got[0], frames[n], offset);
      }
      if (out.events[c] != std::vector<int>{kLock, kRelease}) bench.fail(name + ": events" + listed(out.events[c]));
      continue;
    }
    if (out.queued_at_mark[c].empty() || out.queued_at_mark[c][0] < 1)
      bench.fail(name + ": no candidate queued at the burst start");
    if (k.frame_after) {
      if (got.size() != 1 || got[0].open.length != after[n].length ||
          got[0].open.frame_sequence != after[n].frame_sequence) {
        bench.fail(name + ": the old header locked or the new burst was lost, " + std::to_string(got.size()) +
                   " frames");
      } else {
        bench.check_frame(c, got[0], after[n], offset);
      }
      if (out.events[c] != std::vector<int>{kLock, kRelease}) bench.fail(name + ": events" + listed(out.events[c]));
    } else {
      if (!out.tokens[c].empty()) bench.fail(name + ": tokens" + kinds(out.tokens[c]) + " from the old header");
      if (out.events[c] != std::vector<int>{kRelease}) bench.fail(name + ": events" + listed(out.events[c]));
    }
  }
  std::printf("burst_start_on_due_count: %zu channels, burst starts on decisions 32, 48 and 64 of their bursts\n",
              cases.size());
}

// Reliability of the payload bits, worked out here from the rule of the specification (Erasure decoding). The
// lock decision of each channel's frame is placed at one of the limits of the margin rule, c = 8192 s + place with
// o = place + 4096, and the payload symbols at random places and at the same limits, some behind a branch move of
// the estimate. Frame lengths vary, so the last token carries one, two or three bits.
void test_reliability(Bench &bench) {
  bench.begin("reliability");
  const int kLockPlaces[kChannels] = {0,    64,   192,  256,  320,  3776, 3840, 4032,
                                      4096, 4160, 4352, 4416, 7680, 7936, 8000, 8128};
  const int kPayloadPlaces[] = {0, 1, 255, 256, 257, 3839, 3840, 4095, 4096, 4097, 4352, 4353, 7936, 7937, 8191};
  auto rule = [](int sector, int o, int &margin) {
    const bool up = o >= 4096;
    margin = std::min(15, (up ? 8192 - o : o) >> 8);
    return kSectorToGray[sector & 7] ^ kSectorToGray[(sector + (up ? 1 : 7)) & 7];
  };
  int weak_lock[3] = {};
  int last_counts[4] = {};
  int moved_weak = 0;
  for (int run = 0; run < 3; run++) {
    std::deque<Item> script[kChannels];
    std::vector<Frame> frames;
    std::vector<std::vector<int>> want(kChannels);
    for (int c = 0; c < kChannels; c++) {
      const Frame f = bench.make_frame(8 + 16 * run + c);
      frames.push_back(f);
      script[c].push_back({bench.burst_start(c, bench.uniform(-32768, 32767))});
      for (const FsDecision &d : quiet_noise(bench, c, bench.uniform(3, 8), kHeaderOffset, 320)) script[c].push_back({d});
      for (int j = 0; j < kLockSymbol; j++)
        script[c].push_back({bench.placed(c, f.sectors[j], 0, kHeaderOffset, kHeaderOffset)});
      const int lock_o = kLockPlaces[(c + 5 * run) % kChannels];
      script[c].push_back({bench.placed(c, f.sectors[kLockSymbol], lock_o - 4096, kHeaderOffset, kHeaderOffset)});
      int margin = 0;
      const int lock_weak = rule(f.sectors[kLockSymbol], lock_o, margin);
      weak_lock[lock_weak == 4 ? 0 : lock_weak == 2 ? 1 : 2]++;
      want[c].push_back((lock_weak & 2) ? margin : 15);
      want[c].push_back((lock_weak & 1) ? margin : 15);
      // the estimate moves a branch up or down for a stretch of the payload
      const int branch = bench.uniform(0, 1) ? 1 : -1;
      for (size_t j = kFirstPayload; j < f.sectors.size(); j++) {
        const int p = int(j) - kFirstPayload;
        const bool moved = p >= 10 && p < 30;
        const int o = bench.uniform(0, 3) == 0 ? kPayloadPlaces[bench.uniform(0, 14)] : bench.uniform(0, 8191);
        const int estimate = kHeaderOffset + (moved ? branch * kSector : 0);
        script[c].push_back({bench.placed(c, f.sectors[j], o - 4096, kHeaderOffset, estimate)});
        const int weak = rule(f.sectors[j], o, margin);
        for (int b = 2; b >= 0; b--) want[c].push_back((weak >> b & 1) ? margin : 15);
        if (moved && margin < 15) moved_weak++;
      }
      want[c].resize(f.payload.size());
      for (const FsDecision &d : quiet_noise(bench, c, 70, kHeaderOffset, 320)) script[c].push_back({d});
    }

    Outcome out;
    const std::string name = "reliability " + std::to_string(run);
    bench.run(name, script, 320, 60, out);
    for (int c = 0; c < kChannels; c++) {
      const std::vector<Assembled> got = assemble(out.tokens[c]);
      if (got.size() != 1) {
        bench.fail(name + ": channel " + std::to_string(c) + " delivered " + std::to_string(got.size()) + " frames");
        continue;
      }
      bench.check_frame(c, got[0], frames[c], kHeaderOffset);
      last_counts[got[0].last_count]++;
      if (got[0].reliability != want[c]) {
        size_t first = 0;
        while (first < std::min(got[0].reliability.size(), want[c].size()) &&
               got[0].reliability[first] == want[c][first])
          first++;
        bench.fail(name + ": channel " + std::to_string(c) + " reliabilities differ from the rule from bit " +
                   std::to_string(first) + " of " + std::to_string(want[c].size()));
      }
    }
  }
  std::printf("reliability: lock decisions with the weak bit b0 %d, b1 %d, b2 %d; last tokens of 1, 2 and 3 bits "
              "%d, %d, %d; %d symbols below margin 15 behind a branch move\n",
              weak_lock[0], weak_lock[1], weak_lock[2], last_counts[1], last_counts[2], last_counts[3], moved_weak);
  for (int k = 0; k < 3; k++)
    if (weak_lock[k] == 0) bench.fail("reliability: no lock decision with its weak bit at b" + std::to_string(k));
  for (int n = 1; n <= 3; n++)
    if (last_counts[n] == 0) bench.fail("reliability: no last token of " + std::to_string(n) + " bits");
  if (moved_weak == 0) bench.fail("reliability: no weak symbol behind a branch move");
}

// The longest input hold of the specification (Detector, Timing): every channel has a frame open, the queue holds
// four tokens and all 16 channels are disabled at once, while the payload side takes a token only every third
// cycle. The lock of channel 14 and then that of channel 15 reach the control stage back to back, each pushing two
// tokens, with i_ready low in the second, so the hold starts with four entries. The hold must reach 53 cycles and
// never exceed the 54 of the specification. 53 is the most this case allows, because four entries need a cycle
// without a pop just before the hold.
void test_longest_hold(Bench &bench) {
  bench.begin("longest_hold");
  const int offset = 1024;
  const int kBound = 3 * (4 - 2 + kChannels);
  int longest = 0;
  // a hold that starts with four entries ends when 2 + 16 tokens have left, one with three after 1 + 16
  const int want_pops[3] = {4 - 2 + kChannels, 4 - 2 + kChannels, 3 - 2 + kChannels};
  for (int phase = 0; phase < 3; phase++) {
    const std::string name = "longest_hold " + std::to_string(phase);
    std::vector<std::vector<FsDecision>> sent;
    std::vector<int> lock;
    for (int c = 0; c < kChannels; c++) {
      const Frame f = bench.make_frame(bench.uniform(100, 200));
      const int lead = bench.uniform(3, 8);
      sent.push_back(clean_burst(bench, c, f, lead + kSyncEnd, offset, 320));
      lock.push_back(1 + lead + kLockSymbol);
    }
    // channels 0 to 13 lock one after the other with the output taken, then 14 and 15 lock back to back
    Timeline line;
    uint64_t cycle = 20;
    for (int c = 0; c < kChannels - 2; c++)
      for (int n = 0; n <= lock[c]; n++) line.offer(cycle++, sent[c][n]);
    for (int c = kChannels - 2; c < kChannels; c++)
      for (int n = 0; n < lock[c]; n++) line.offer(cycle++, sent[c][n]);
    const uint64_t last_lock = cycle + 30;
    line.offer(last_lock, sent[kChannels - 2][lock[kChannels - 2]]);
    const size_t lock_offer = line.offers.size();
    line.offer(last_lock + 1, sent[kChannels - 1][lock[kChannels - 1]]);
    // the second lock is in the control stage 8 cycles after it is taken, the hold starts in the cycle after
    const uint64_t control = last_lock + 9;
    const uint64_t disable = control + 1;
    for (uint64_t n = control - 3; n < control + 3 * kBound; n++)
      line.ready.push_back({n, (n + 3 - control + phase) % 3 == 2});
    line.ready.push_back({control + 3 * kBound, true});
    line.enables = {{disable, uint16_t(0)}};
    line.length = control + 4 * kBound;

    Timed out;
    bench.run_timed(name, line, 320, 60, out);
    if (out.control[lock_offer] != control)
      bench.fail(name + ": the last lock was in the control stage in cycle " + std::to_string(out.control[lock_offer]) +
                 ", planned " + std::to_string(control));
    const size_t occupied = out.pushed_before[disable] - out.popped_before[disable];
    int held = 0;
    for (uint64_t n = disable; n < line.length && !out.ready_out[n]; n++) held++;
    // the queue never empties in this hold, so its cycles without an output wait are those with a pop
    const size_t pops = out.popped_before[disable + held] - out.popped_before[disable];
    int hold_max = 0;
    int run = 0;
    for (bool ready : out.ready_out) {
      run = ready ? 0 : run + 1;
      hold_max = std::max(hold_max, run);
    }
    int aborts = 0;
    for (int c = 0; c < kChannels; c++) {
      const std::vector<Token> &t = out.tokens[c];
      aborts += !t.empty() && t.back().kind == kAbort;
      if (t.size() < 3 || t[0].kind != kOpen || t.back().kind != kAbort)
        bench.fail(name + ": channel " + std::to_string(c) + " tokens" + kinds(t));
    }
    std::printf("%s: %zu tokens queued when the hold starts, %d aborts, input held for %d cycles with %zu pops, "
                "longest hold %d, bound %d\n", name.c_str(), occupied, aborts, held, pops, hold_max, kBound);
    if (pops != size_t(want_pops[phase]))
      bench.fail(name + ": " + std::to_string(pops) + " tokens left during the hold, the case needs " +
                 std::to_string(want_pops[phase]));
    // with i_ready high in the cycle of the second lock a token leaves, so that hold starts with three
    const size_t want_occupied = phase == 2 ? 3 : 4;
    if (occupied != want_occupied || out.ready_out[disable])
      bench.fail(name + ": " + std::to_string(occupied) + " tokens queued at the disable, the case needs " +
                 std::to_string(want_occupied));
    if (aborts != kChannels) bench.fail(name + ": " + std::to_string(aborts) + " channels aborted");
    if (hold_max > kBound) bench.fail(name + ": held for " + std::to_string(hold_max) + " cycles");
    longest = std::max(longest, held);
  }
  if (longest != kBound - 1)
    bench.fail("longest_hold: the longest hold was " + std::to_string(longest) + " cycles, the case allows " +
               std::to_string(kBound - 1));
}
}  // namespace

// Reference flags and victim time stamps. One decision of each channel a period, so every decision reads
// a flag of its own, and each channel has a sync word referenced in full or broken in one place. A frame
// carries the flag when its 16 sync symbols were all referenced (Design specification, Adjacent-channel
// interference canceller, Reference flag and time stamps). Channels 2 and 6 also fail a first candidate
// before the frame that locks, one with the flag and one without, so the frame must take its own.
struct ReferenceCase {
  int channel;
  bool victim;
  int broken;        // sync symbol 0 to 15 whose flag is clear, -1 for none
  bool lead_clear;   // clear flags on every decision before the sync word
  int failed;        // a failed candidate ahead: -1 none, 0 unreferenced, 1 referenced
  bool want;
};

void test_reference_run(Bench &bench) {
  bench.begin("reference_run");
  const ReferenceCase cases[] = {
      {1, true, -1, false, -1, true},   // all referenced, on a victim
      {3, false, 7, false, -1, false},  // one sync symbol not referenced
      {4, true, -1, true, -1, true},    // exactly the 16 sync symbols referenced
      {5, false, 0, false, -1, false},  // the first sync symbol not referenced, a run of 15
      {2, true, 9, false, 1, false},    // referenced failed candidate, then a broken one locks
      {6, false, -1, false, 0, true},   // unreferenced failed candidate, then a full one locks
  };
  const int offset = 640;
  const int threshold = 320;
  const int search_length = 250;
  const uint64_t period_cycles = 180;  // four matched filter samples 45 cycles apart
  // Period of the matched filter in a cycle of run_timed: the fourth sample of each period is at cycle
  // 136 + 180 * k, and the period steps there
  auto period_at = [&](uint64_t cycle) { return cycle < 136 ? 0 : int((cycle - 136) / period_cycles) + 1; };
  const uint64_t start = 70 * period_cycles;  // the ring holds 48 periods and more before the first lock

  bench.victims = 0;
  bench.reference_table.fill(0);
  Timeline line;
  struct Planned {
    int last_sync_offer = 0;
    uint64_t last_sync_cycle = 0;
  };
  std::vector<Planned> planned;
  size_t longest = 0;
  std::vector<std::vector<FsDecision>> bursts;
  std::vector<std::vector<bool>> flags;
  for (const ReferenceCase &rc : cases) {
    const int c = rc.channel;
    if (rc.victim) bench.victims |= uint16_t(1u << c);
    std::vector<FsDecision> sent;
    std::vector<bool> flag;
    int lead = bench.uniform(3, 8);
    if (rc.failed >= 0) {
      // A first frame whose header fails, with a header symbol three sectors off
      const Frame bad = bench.make_frame(bench.uniform(5, 15));
      std::vector<FsDecision> first = clean_burst(bench, c, bad, lead + kSyncEnd, offset, threshold);
      first.resize(1 + lead + kLockSymbol + 1);
      for (int attempt = 0; attempt < 20; attempt++) {
        const int victim = 1 + lead + kSyncEnd + bench.uniform(0, 12);
        first[victim] = bench.placed(c, (bad.sectors[victim - 1 - lead] + 3) & 7, 0, offset, offset);
        if (!expect_after(first, lead + kSyncEnd).lock) break;
      }
      if (expect_after(first, lead + kSyncEnd).lock) bench.fail("no failing header drawn");
      for (size_t n = 0; n < first.size(); n++) {
        const bool in_sync = int(n) > lead + kSyncEnd - 16 && int(n) <= lead + kSyncEnd;
        flag.push_back(rc.failed ? true : !in_sync || int(n) != lead + kSyncEnd - 4);
      }
      sent = first;
      const std::vector<FsDecision> gap = quiet_noise(bench, c, 20, offset, threshold);
      sent.insert(sent.end(), gap.begin(), gap.end());
      flag.insert(flag.end(), gap.size(), true);
    }
    const Frame f = bench.make_frame(bench.uniform(5, 15));
    std::vector<FsDecision> second = clean_burst(bench, c, f, lead + kSyncEnd, offset, threshold);
    if (rc.failed >= 0) second.erase(second.begin(), second.begin() + 1 + lead);
    const int sync_last = int(sent.size()) + (rc.failed >= 0 ? kSyncEnd - 1 : lead + kSyncEnd);
    sent.insert(sent.end(), second.begin(), second.end());
    for (size_t n = flag.size(); n < sent.size(); n++) {
      const int sync_index = int(n) - (sync_last - 15);
      bool value = true;
      if (sync_index < 0 && rc.lead_clear) value = false;
      if (sync_index == rc.broken) value = false;
      flag.push_back(value);
    }
    planned.push_back({sync_last, 0});
    longest = std::max(longest, sent.size());
    bursts.push_back(sent);
    flags.push_back(flag);
  }

  // Offers by the cycle, each channel one period after the other, and their flags by period
  for (size_t n = 0; n < longest; n++) {
    for (size_t k = 0; k < bursts.size(); k++) {
      if (n >= bursts[k].size()) continue;
      const uint64_t cycle = start + n * period_cycles + 20 * k;
      line.offer(cycle, bursts[k][n]);
      const int period = period_at(cycle);
      if (flags[k][n]) bench.reference_table[(period - kReferenceLag) & 255] |= uint16_t(1u << cases[k].channel);
      if (int(n) == planned[k].last_sync_offer) planned[k].last_sync_cycle = cycle;
    }
  }
  line.length = start + longest * period_cycles + 400;
  if (period_at(line.length) - period_at(start) + kReferenceLag >= 256) bench.fail("the run spans more than 256 periods");

  Timed out;
  bench.run_timed("reference_run", line, threshold, search_length, out);
  for (size_t n = 0; n < line.offers.size(); n++) {
    if (out.taken[n] != line.offers[n].cycle) {
      bench.fail("reference_run: decision " + std::to_string(n) + " taken in cycle " + std::to_string(out.taken[n]) +
                 ", offered in " + std::to_string(line.offers[n].cycle));
      break;
    }
  }

  for (size_t k = 0; k < bursts.size(); k++) {
    const ReferenceCase &rc = cases[k];
    const std::string where = "reference_run channel " + std::to_string(rc.channel);
    const std::vector<Assembled> got = assemble(out.tokens[rc.channel]);
    if (got.size() != 1) {
      bench.fail(where + ": " + std::to_string(got.size()) + " frames");
      continue;
    }
    const bool crc_failed =
        std::find(out.events[rc.channel].begin(), out.events[rc.channel].end(), kCrcFailure) !=
        out.events[rc.channel].end();
    if (crc_failed != (rc.failed >= 0))
      bench.fail(where + (crc_failed ? ": a candidate failed" : ": the first candidate did not fail"));
    if (got[0].open.reference != rc.want)
      bench.fail(where + ": reference flag " + std::to_string(int(got[0].open.reference)) + ", want " +
                 std::to_string(int(rc.want)));
    // The station time written at the first sample of the candidate's period, less the delay on a victim
    // (no period of this run wraps)
    const int period = period_at(planned[k].last_sync_cycle) - (rc.victim ? kCancelDelay : 0);
    const uint64_t written = 136 + period_cycles * uint64_t(period - 1);
    const uint64_t stamp = 7000000019ull + written * 11;
    if (got[0].open.time_stamp != stamp)
      bench.fail(where + ": time stamp " + std::to_string(got[0].open.time_stamp) + ", want " + std::to_string(stamp));
    std::printf("%s: %s, reference flag %d, time stamp of period %d\n", where.c_str(),
                rc.victim ? "victim" : "not a victim", int(got[0].open.reference), period);
  }
  bench.victims = 0;
  bench.reference_table.fill(0);
}

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vlrx_frame_sync>(context.get());

  uint64_t seed = 0x51ab7e;
  for (int arg = 1; arg < argc; arg++) {
    const std::string text = argv[arg];
    if (text.rfind("+tb_seed=", 0) == 0) seed = std::stoull(text.substr(9));
  }
  Bench bench(dut.get(), seed);
  dut->i_clk = 0;
  test_branch_moves(bench);
  test_burst_start_in_search(bench);
  test_burst_start_full_queue(bench);
  test_header_decision(bench);
  test_frame_frequency(bench);
  test_payload_k_sym(bench);
  test_false_candidate(bench);
  test_back_to_back_checks(bench);
  test_header_due(bench);
  test_strong_gate(bench);
  test_disable_at_lock(bench);
  test_disable_stalled(bench);
  test_disable_two_channels(bench);
  test_burst_start_on_due_count(bench);
  test_reliability(bench);
  test_longest_hold(bench);
  test_reference_run(bench);
  bench.begin("header_due");
  std::printf("header_due: o_header_due compared in %llu channel cycles, high in %llu; it rose %d times, stayed up "
              "over %d failed checks and was cleared by %d failed checks, %d locks and %d burst starts\n",
              (unsigned long long)bench.due_checks, (unsigned long long)bench.due_high_checks, bench.due_rises,
              bench.due_held_over_failure, bench.due_cleared_by_failure, bench.due_cleared_by_lock,
              bench.due_cleared_by_burst_start);
  if (bench.due_held_over_failure == 0 || bench.due_cleared_by_failure == 0 || bench.due_cleared_by_lock == 0 ||
      bench.due_cleared_by_burst_start == 0)
    bench.fail("o_header_due was not seen held over a failed check and cleared by a failed check, a lock and a "
               "burst start");
  dut->final();
  if (bench.failures) {
    std::printf("FAIL: %d errors\n", bench.failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
