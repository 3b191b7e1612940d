// Frame sync directed tests: branch moves of the frequency estimate after the lock, burst starts during a search,
// header retries on the weakest symbols
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlrx_frame_sync.h"
#include "frame_sync_model.h"
#include "frame_sync_ports.h"
#include "verilated.h"

using namespace lrx_model;

namespace {

constexpr int kChannels = 16;
constexpr uint64_t kWatchdogCycles = 400000;
constexpr int kSector = 8192;

// Decision with checks on the model before or after it is processed
enum Mark { kNoMark = 0, kQueueBefore = 1, kMagnitudeAfter = 2 };

struct Item {
  FsDecision d;
  int mark = kNoMark;
};

struct Assembled {
  Token open;
  std::vector<int> bits;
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
  uint64_t tokens_checked = 0;
};

std::vector<Assembled> assemble(const std::vector<Token> &tokens) {
  std::vector<Assembled> frames;
  for (const Token &t : tokens) {
    if (t.kind == kOpen) {
      Assembled a;
      a.open = t;
      frames.push_back(a);
    } else if (t.kind == kBits && !frames.empty()) {
      for (int b = t.bit_count - 1; b >= 0; b--) frames.back().bits.push_back((t.bits >> b) & 1);
      if (t.last) frames.back().complete = true;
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
    const int coded = length + 6 * ((length + 248) / 249);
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
    d.timing = uniform(0, 65535);
    d.power = uniform(0, 65535);
    return d;
  }

  // A decision whose corrected angle is exactly the true sector plus deviation
  FsDecision detect_exact(int channel, int sector, int offset, int deviation) {
    FsDecision d;
    d.channel = channel;
    d.diff_phase = int(wrap_signed(sector * kSector + offset + deviation, 16));
    d.frequency = int(wrap_signed(offset, 16));
    d.bits = kSectorToGray[((d.diff_phase - d.frequency + 4096) & 0xFFFF) >> 13];
    d.timing = uniform(0, 65535);
    d.power = uniform(0, 65535);
    return d;
  }

  FsDecision burst_start(int channel, int phase) {
    FsDecision d;
    d.channel = channel;
    d.burst_start = true;
    d.diff_phase = int(wrap_signed(phase, 16));
    d.frequency = 0;
    d.bits = kSectorToGray[((d.diff_phase + 4096) & 0xFFFF) >> 13];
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
    std::deque<Token> expected[kChannels];

    dut_->i_rst_n = 0;
    dut_->i_valid = 0;
    dut_->i_ready = 0;
    dut_->i_mf_valid = 0;
    dut_->i_enable = 0xFFFF;
    dut_->i_sync_threshold = threshold;
    dut_->i_search_length = search_length;
    for (int n = 0; n < 4; n++) tick();
    dut_->i_rst_n = 1;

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
      dut_->eval();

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
        if (pending.mark == kMagnitudeAfter) out.magnitude_at_mark[c].push_back(model.last_magnitude);
        for (const Token &t : model.tokens) expected[c].push_back(t);
        for (int e : model.events) out.model_events[c].push_back(e);
        if (last_fire && last_channel == c) back_to_back++;
        last_channel = c;
        last_accept = cycle;
        pending_valid = false;
      }
      last_fire = in_fire;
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

  // Random symbols after a frame may make false candidates, whose failed
  // checks are left out
  void check_events(int channel, std::vector<int> got, const std::vector<int> &want) {
    while (got.size() > want.size() && got.back() == kCrcFailure) got.pop_back();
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
  std::mt19937_64 rng_;
  std::string test_;
};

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
  for (int c = 0; c < 5; c++) {
    script[c].push_back({bench.burst_start(c, 0)});
    bench.noise(script[c], c, before[c], 0, 0);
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
}

// Header symbols pushed close to a sector edge: decided one sector off when
// error is set, else on the right side. Equal margins give equal reliabilities.
struct WeakSymbol {
  int symbol;  // header symbol, 0 sent first
  int margin;  // distance from the edge, angle units
  int side;    // +1 or -1
  bool error;
};

int weak_deviation(const WeakSymbol &w) {
  return w.error ? w.side * (4096 + w.margin) : w.side * (4096 - w.margin);
}

// Header bits of the decided header symbols with the given weak symbols moved
// to the neighbour behind their nearer edge, straight from the frame format
struct HeaderRead {
  int bits[42];
  bool pass;
};

HeaderRead read_weak_header(const Frame &f, const std::vector<WeakSymbol> &weak, unsigned moved) {
  int sectors[14];
  for (int m = 0; m < 14; m++) sectors[m] = f.sectors[kSyncEnd + m];
  for (size_t j = 0; j < weak.size(); j++) {
    const WeakSymbol &w = weak[j];
    // Decided sector, then the second choice across the nearer edge
    int decided = w.error ? sectors[w.symbol] + w.side : sectors[w.symbol];
    if ((moved >> j) & 1) decided = w.error ? decided - w.side : decided + w.side;
    sectors[w.symbol] = decided & 7;
  }
  HeaderRead r;
  for (int m = 0; m < 14; m++) {
    const int g = kSectorToGray[sectors[m]];
    for (int b = 0; b < 3; b++) r.bits[3 * m + b] = (g >> (2 - b)) & 1;
  }
  int length = 0;
  for (int b = 0; b < 12; b++) length = (length << 1) | r.bits[b];
  int received = 0;
  for (int b = 24; b < 40; b++) received = (received << 1) | r.bits[b];
  r.pass = crc16_bits(r.bits, 24) == received && length >= 1 && length <= 2000;
  return r;
}

struct RetryCase {
  std::string name;
  Frame frame;
  std::vector<WeakSymbol> weak;
  bool lock;
};

// Three and four wrong symbols among the four weakest, reliability ties, and a
// header where two retries pass with different header bits
void test_weak_retry(Bench &bench) {
  std::vector<RetryCase> cases;
  auto add = [&](const std::string &name, std::vector<WeakSymbol> weak, bool lock) {
    RetryCase c;
    c.name = name;
    c.frame = bench.make_frame(bench.uniform(20, 120));
    c.weak = weak;
    c.lock = lock;
    cases.push_back(c);
  };
  // Reliabilities 2, 5, 8, 11, a right symbol weakest
  add("three errors behind a right symbol", {{3, 40, 1, false}, {0, 90, -1, true}, {9, 130, 1, true},
      {13, 180, -1, true}}, true);
  add("three errors, the fourth weakest right", {{12, 40, -1, true}, {5, 90, 1, true}, {1, 130, -1, true},
      {7, 180, 1, false}}, true);
  add("four errors", {{2, 40, 1, true}, {6, 90, -1, true}, {10, 130, 1, true}, {11, 180, -1, true}}, true);
  add("four errors with the newest symbol", {{13, 60, 1, true}, {4, 100, -1, true}, {8, 150, 1, true},
      {0, 200, -1, true}}, true);
  // A fifth wrong symbol is out of reach
  add("five errors", {{1, 40, 1, true}, {3, 90, -1, true}, {5, 130, 1, true}, {7, 180, -1, true},
      {9, 220, 1, true}}, false);
  // Five equal reliabilities, newest first: the four newest are taken
  add("tie, errors on the four newest", {{13, 100, 1, true}, {11, 100, -1, true}, {8, 100, 1, true},
      {5, 100, -1, true}, {2, 100, 1, false}}, true);
  add("tie, errors on the four oldest", {{13, 100, 1, false}, {11, 100, -1, true}, {8, 100, 1, true},
      {5, 100, -1, true}, {2, 100, 1, true}}, false);

  // Two passing retries with different header bits, found by search
  int trials = 0;
  bool found = false;
  while (!found && trials < 400000) {
    RetryCase c;
    c.name = "two retries with different headers";
    c.frame = bench.make_frame(bench.uniform(20, 40));
    for (int attempt = 0; attempt < 2000 && !found; attempt++, trials++) {
      c.weak.clear();
      bool used[14] = {};
      for (int j = 0; j < 4; j++) {
        int m;
        do {
          m = bench.uniform(0, 13);
        } while (used[m]);
        used[m] = true;
        c.weak.push_back({m, 40 + 50 * j, bench.uniform(0, 1) ? 1 : -1, bench.uniform(0, 1) == 1});
      }
      if (read_weak_header(c.frame, c.weak, 0).pass) continue;
      int first = -1;
      bool differ = false;
      for (unsigned v = 1; v < 16; v++) {
        const HeaderRead r = read_weak_header(c.frame, c.weak, v);
        if (!r.pass) continue;
        if (first < 0) {
          first = int(v);
        } else {
          const HeaderRead f = read_weak_header(c.frame, c.weak, unsigned(first));
          if (!std::equal(r.bits, r.bits + 40, f.bits)) differ = true;
        }
      }
      if (differ) {
        c.lock = false;
        cases.push_back(c);
        found = true;
      }
    }
  }
  if (!found) bench.fail("no header with two different passing retries found");

  // Every case must read as intended before the run
  for (const RetryCase &c : cases) {
    unsigned wrong = 0;
    for (size_t j = 0; j < c.weak.size() && j < 4; j++)
      if (c.weak[j].error) wrong |= 1u << j;
    bool all_reachable = true;
    for (size_t j = 4; j < c.weak.size(); j++)
      if (c.weak[j].error) all_reachable = false;
    if (c.lock && !(all_reachable && read_weak_header(c.frame, c.weak, wrong).pass))
      bench.fail(c.name + ": the intended retry does not pass");
  }

  std::deque<Item> script[kChannels];
  const int offset = 2000;
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const RetryCase &r = cases[n];
    script[c].push_back({bench.burst_start(c, bench.uniform(-32768, 32767))});
    bench.noise(script[c], c, bench.uniform(3, 8), offset, offset);
    for (size_t j = 0; j < r.frame.sectors.size(); j++) {
      const int m = int(j) - kSyncEnd;
      const WeakSymbol *weak = nullptr;
      for (const WeakSymbol &w : r.weak)
        if (w.symbol == m) weak = &w;
      if (weak) {
        script[c].push_back({bench.detect_exact(c, r.frame.sectors[j], offset, weak_deviation(*weak))});
      } else {
        script[c].push_back({bench.detect(c, r.frame.sectors[j], offset, offset)});
      }
    }
    bench.noise(script[c], c, 70, offset, offset);
  }

  Outcome out;
  int payload_only = 0;
  bench.run("weak_retry", script, 320, 60, out);
  if (out.tokens_checked == 0) bench.fail("no token checked");
  for (size_t n = 0; n < cases.size(); n++) {
    const int c = int(n);
    const RetryCase &r = cases[n];
    const std::vector<Assembled> got = assemble(out.tokens[c]);
    if (r.lock) {
      if (got.size() != 1) {
        bench.fail(r.name + ": delivered " + std::to_string(got.size()) + " frames");
        continue;
      }
      // A wrong newest symbol that differs only in its payload bits reads the
      // same header either way, and the lock keeps the decided bits
      Frame want = r.frame;
      for (const WeakSymbol &w : r.weak) {
        if (w.symbol != 13 || !w.error) continue;
        const int sent = kSectorToGray[r.frame.sectors[kSyncEnd + 13]];
        const int decided = kSectorToGray[(r.frame.sectors[kSyncEnd + 13] + w.side) & 7];
        if (((sent ^ decided) & 4) == 0) {
          want.payload[0] = (decided >> 1) & 1;
          want.payload[1] = decided & 1;
          payload_only++;
        }
      }
      bench.check_frame(c, got[0], want, offset);
      bench.check_events(c, out.events[c], {kLock, kRelease});
    } else {
      if (!got.empty()) bench.fail(r.name + ": locked");
      if (std::find(out.events[c].begin(), out.events[c].end(), kCrcFailure) == out.events[c].end())
        bench.fail(r.name + ": no failed header check");
    }
  }
  std::printf("weak_retry: %zu cases, %d with a wrong newest symbol outside the header, ambiguous header found "
              "after %d trials\n",
              cases.size(), payload_only, trials);
}

}  // namespace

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
  test_weak_retry(bench);
  dut->final();
  if (bench.failures) {
    std::printf("FAIL: %d errors\n", bench.failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
