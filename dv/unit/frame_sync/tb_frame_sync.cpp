// Frame sync unit test: decision streams built from the frame format on all channels
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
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
constexpr uint64_t kWatchdogCycles = 6000000;
constexpr int kSearchLength = 60;
constexpr int kNormalThreshold = 320;
// Canceller victims, and periods of station time written before the first decision so that a
// victim's time stamp, 48 periods back, is always one of this run
constexpr uint16_t kVictims = 0x9C63;
constexpr int kStampPrefill = 64;

// One scripted step of a channel
struct Step {
  bool disable = false;
  bool burst_start = false;
  int sector = 0;            // true differential sector
  int offset = 0;            // true rotation per symbol, angle units
  int sector_error = 0;      // detector estimate off by this many sectors
  int noise = 0;             // phase noise bound, angle units
  int edge = 0;              // pushed just past the sector edge, up (+1) or down (-1)
  bool watch_candidate = false;
  bool false_check = false;  // checks the candidate three symbols ahead of the sync word
  bool true_check = false;   // checks the candidate of the frame's last sync symbol
  int intent = -1;           // index of an intended frame whose last sync symbol this is
};

struct IntendedFrame {
  int channel = 0;
  int length = 0;
  int frame_type = 0;
  int frame_sequence = 0;
  int offset = 0;
  std::vector<int> payload;  // 8 * C bits
  bool delivered = false;
  bool false_sync_seen = false;
  bool in_false_sync_phase = false;
  int weak_errors = 0;
};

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

// A decision on its way to the control stage, with the header-due bit that
// the bit-true model gives after it
struct InFlight {
  int channel;
  bool due;
  int moves;
};

double exact_correlation(const std::vector<int> &diffs, int end) {
  std::complex<double> sum = 0;
  for (int i = 0; i < 16; i++) {
    const int d = end - 15 + i >= 0 ? diffs[end - 15 + i] : 0;
    sum += std::polar(1.0, (d - kSyncWord[i]) * M_PI / 4.0);
  }
  return std::abs(sum);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vlrx_frame_sync>(context.get());

  // +tb_seed=N picks another stimulus, the default is fixed
  uint64_t seed = 0xf5a9e1;
  for (int arg = 1; arg < argc; arg++) {
    const std::string text = argv[arg];
    if (text.rfind("+tb_seed=", 0) == 0) seed = std::stoull(text.substr(9));
  }
  std::mt19937_64 rng(seed);
  auto uniform = [&](int low, int high) {
    return int(std::uniform_int_distribution<int>(low, high)(rng));
  };

  FrameSyncModel model;
  // The canceller's reference flags of the last 256 periods, one mask a period, written as each
  // period begins. Channels 0, 4, 8 and 12 are always referenced, 1, 5, 9 and 13 mostly, 2, 6,
  // 10 and 14 never and the others half the time. A flag is read 16 periods after it is written
  // and rewritten 240 periods later, so the model and the unit read the same one.
  std::mt19937_64 reference_rng(seed * 31 + 7);
  std::vector<uint16_t> reference_table(256);
  auto draw_reference = [&]() {
    uint16_t mask = 0;
    for (int c = 0; c < kChannels; c++) {
      const int chance = std::uniform_int_distribution<int>(0, 99)(reference_rng);
      const int kind = c % 4;
      const bool flag = kind == 0 || (kind == 1 && chance < 85) || (kind == 3 && chance < 50);
      if (flag) mask |= uint16_t(1u << c);
    }
    return mask;
  };
  for (uint16_t &mask : reference_table) mask = draw_reference();
  model.victims = kVictims;
  model.reference_flag = [&](int channel, int period) {
    return bool((reference_table[period & 255] >> channel) & 1);
  };
  const bool trace = std::getenv("TB_TRACE") != nullptr;
  model.debug = trace;
  model.search_length = kSearchLength;
  model.threshold = kNormalThreshold;
  // The bit-true model takes the same decisions, for o_header_due
  lrx::FrameSync bit_true;
  bit_true.search_length = kSearchLength;
  bit_true.sync_threshold = kNormalThreshold;

  std::vector<IntendedFrame> intents;
  std::deque<Step> script[kChannels];
  int failures = 0;
  uint64_t cycle = 0;
  auto fail = [&](const std::string &message) {
    if (failures < 25) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, message.c_str());
    failures++;
  };

  // Frame builder from the frame format
  auto header_bits = [&](int length, int type, int sequence, std::vector<int> &out) {
    int bits[40];
    for (int b = 0; b < 12; b++) bits[b] = (length >> (11 - b)) & 1;
    for (int b = 0; b < 4; b++) bits[12 + b] = (type >> (3 - b)) & 1;
    for (int b = 0; b < 8; b++) bits[16 + b] = (sequence >> (7 - b)) & 1;
    const uint16_t crc = crc16_bits(bits, 24);
    for (int b = 0; b < 16; b++) bits[24 + b] = (crc >> (15 - b)) & 1;
    out.assign(bits, bits + 40);
  };

  auto add_noise_symbols = [&](int channel, int count, int offset, int error, int noise) {
    for (int n = 0; n < count; n++) {
      Step s;
      s.sector = uniform(0, 7);
      s.offset = offset;
      s.sector_error = error;
      s.noise = noise;
      script[channel].push_back(s);
    }
  };

  // Ramp, sync word, header and payload; cut_payload < 0 sends the whole frame
  auto add_frame = [&](int channel, int length, bool corrupt_header, int offset, int error,
                       int noise, int cut_payload, bool intended, const int *ramp_override,
                       int weak_errors = 0, int header_noise = 0) {
    const int type = uniform(0, 15);
    const int sequence = uniform(0, 255);
    std::vector<int> bits;
    header_bits(length, type, sequence, bits);
    const int coded = (length >= 1 && length <= 2000) ? length + 6 * ((length + 248) / 249) : 20;
    std::vector<int> payload;
    for (int b = 0; b < 8 * coded; b++) payload.push_back(uniform(0, 1));
    bits.insert(bits.end(), payload.begin(), payload.end());
    while (bits.size() % 3) bits.push_back(0);

    std::vector<int> sectors;
    sectors.push_back(ramp_override ? 0 : uniform(0, 7));
    for (int r = 1; r < 4; r++) sectors.push_back(ramp_override ? ramp_override[r - 1] : 0);
    for (int i = 0; i < 16; i++) sectors.push_back(kSyncWord[i]);
    for (size_t g = 0; g < bits.size(); g += 3) {
      sectors.push_back(kGrayToSector[(bits[g] << 2) | (bits[g + 1] << 1) | bits[g + 2]]);
    }
    if (corrupt_header) {
      const int victim = 20 + uniform(0, 12);
      sectors[victim] = (sectors[victim] + uniform(1, 7)) & 7;
    }
    // Header symbols decided one sector off, close to the edge
    std::vector<int> edges(sectors.size(), 0);
    for (int w = 0; w < weak_errors; w++) {
      int victim;
      do {
        victim = 20 + uniform(0, 12);
      } while (edges[victim] != 0);
      edges[victim] = uniform(0, 1) ? 1 : -1;
    }
    size_t count = sectors.size();
    if (cut_payload >= 0) count = std::min(count, size_t(20 + 14 + cut_payload));

    int intent_index = -1;
    if (intended) {
      IntendedFrame f;
      f.channel = channel;
      f.length = length;
      f.frame_type = type;
      f.frame_sequence = sequence;
      f.offset = offset;
      f.payload = payload;
      f.weak_errors = weak_errors;
      intents.push_back(f);
      intent_index = int(intents.size()) - 1;
    }
    for (size_t n = 0; n < count; n++) {
      Step s;
      s.sector = sectors[n];
      s.offset = offset;
      s.sector_error = error;
      s.noise = n >= 20 && n < 34 && header_noise ? header_noise : noise;
      s.edge = edges[n];
      if (n == 19) s.intent = intent_index;
      if (ramp_override && n == 16) s.watch_candidate = true;
      if (ramp_override && n == 30) s.false_check = true;
      if (n == 33 && intent_index >= 0) s.true_check = true;
      script[channel].push_back(s);
    }
  };

  auto add_burst_start = [&](int channel, int offset, int error, int noise) {
    Step s;
    s.burst_start = true;
    s.sector = uniform(0, 7);
    s.offset = offset;
    s.sector_error = error;
    s.noise = noise;
    script[channel].push_back(s);
  };

  const int kOffsets[] = {0, 3745, -3745, 3121};  // 0, +-600 Hz, 500 Hz per symbol
  const int kErrors[] = {0, 1, -1, 3, -3};
  auto pick_length = [&]() {
    const int choice = uniform(0, 9);
    if (choice == 0) return 249;
    if (choice == 1) return 250;
    return uniform(1, 60);
  };

  // Coverage of the scenarios
  int scenario_count[10] = {};

  auto build_phase_one = [&](int bursts_per_channel) {
    for (int c = 0; c < kChannels; c++) {
      for (int b = 0; b < bursts_per_channel; b++) {
        const int offset = kOffsets[uniform(0, 3)];
        const int error = kErrors[uniform(0, 4)];
        const int noise = 600;
        int kind = (c == 0 && b == bursts_per_channel - 1) ? 7 : uniform(0, 8);
        if (kind == 8) {
          kind = 9;
        } else if (kind == 7 && !(c == 0 && b == bursts_per_channel - 1)) {
          kind = 8;
        }
        // the last burst of channel 1 always has three weak symbols
        const bool three_weak = c == 1 && b == bursts_per_channel - 1;
        if (three_weak) kind = 8;
        scenario_count[kind]++;
        add_burst_start(c, offset, error, noise);
        add_noise_symbols(c, uniform(2, 10), offset, error, noise);
        switch (kind) {
          case 0:  // one frame, search expires afterwards
            add_frame(c, pick_length(), false, offset, error, noise, -1, true, nullptr);
            add_noise_symbols(c, uniform(0, 90), offset, error, noise);
            break;
          case 1:  // two frames with a 4-symbol gap, the second from the running stream
            add_frame(c, pick_length(), false, offset, error, noise, -1, true, nullptr);
            add_noise_symbols(c, 4, offset, error, noise);
            add_frame(c, pick_length(), false, offset, error, noise, -1, true, nullptr);
            add_noise_symbols(c, uniform(0, 90), offset, error, noise);
            break;
          case 2:  // header symbol corrupted
            add_frame(c, pick_length(), true, offset, error, noise, -1, false, nullptr);
            add_noise_symbols(c, 70, offset, error, noise);
            break;
          case 3:  // length out of range with a good CRC
            add_frame(c, uniform(0, 1) ? 0 : 2001, false, offset, error, noise, -1, false, nullptr);
            add_noise_symbols(c, 70, offset, error, noise);
            break;
          case 4:  // burst start while the frame is open
            add_frame(c, uniform(20, 60), false, offset, error, noise, uniform(1, 30), false, nullptr);
            break;
          case 5: {  // channel disable while the frame is open
            add_frame(c, uniform(20, 60), false, offset, error, noise, uniform(1, 30), false, nullptr);
            Step s;
            s.disable = true;
            script[c].push_back(s);
            break;
          }
          case 6:  // no frame at all: search expiry and release
            add_noise_symbols(c, 80, offset, error, noise);
            break;
          case 8:  // one to three weak header symbols on the wrong side of the edge
            add_frame(c, pick_length(), false, offset, error, noise, -1, true, nullptr, three_weak ? 3 : uniform(1, 3));
            add_noise_symbols(c, uniform(0, 90), offset, error, noise);
            break;
          case 9:  // header symbols spread over more than a sector, so any pattern count can come up
            add_frame(c, pick_length(), false, offset, error, noise, -1, false, nullptr, 0, 5000);
            add_noise_symbols(c, 70, offset, error, noise);
            break;
          case 7:  // maximum length frame at 600 Hz, estimate off by one sector
            add_frame(c, 2000, false, 3745, 1, noise, -1, true, nullptr);
            add_noise_symbols(c, 70, 3745, 1, noise);
            break;
        }
      }
    }
  };

  // False sync three symbols ahead of the true one: pick the three symbols
  // before the sync word that make the correlation there strongest
  int false_sync_threshold = 0;
  int best_ramp[3] = {0, 0, 0};
  {
    double best = -1;
    for (int choice = 0; choice < 512; choice++) {
      std::vector<int> diffs(10, 0);
      diffs.push_back(choice & 7);
      diffs.push_back((choice >> 3) & 7);
      diffs.push_back((choice >> 6) & 7);
      for (int i = 0; i < 16; i++) diffs.push_back(kSyncWord[i]);
      const int peak = int(diffs.size()) - 1;
      const double early = exact_correlation(diffs, peak - 3);
      double others = 0;
      for (int w = peak - 15; w <= peak - 4; w++) others = std::max(others, exact_correlation(diffs, w));
      if (early > best && others < early - 0.7) {
        best = early;
        best_ramp[0] = choice & 7;
        best_ramp[1] = (choice >> 3) & 7;
        best_ramp[2] = (choice >> 6) & 7;
      }
    }
    false_sync_threshold = int(std::floor(32.0 * (best - 0.3)));
    std::printf("frame_sync: false sync window |C| = %.3f, threshold %d for that phase\n", best,
                false_sync_threshold);
    if (best < 3.0) fail("no usable false sync pattern");
  }

  auto build_phase_two = [&]() {
    for (int c = 0; c < kChannels; c++) {
      add_burst_start(c, 0, 0, 0);
      for (int n = 0; n < 10; n++) {
        Step s;
        s.sector = 0;
        script[c].push_back(s);
      }
      add_frame(c, uniform(1, 30), false, 0, 0, 0, -1, true, best_ramp);
      intents.back().in_false_sync_phase = true;
      add_noise_symbols(c, 70, 0, 0, 0);
    }
  };

  int burst_weights[kChannels];
  for (int &code : burst_weights) code = weights_code(1, 0, 0);

  // Decision from a step, as the detector would have made it
  auto make_decision = [&](int channel, const Step &s, int period) {
    FsDecision d;
    d.channel = channel;
    d.burst_start = s.burst_start;
    d.period = period;
    const int estimate_noise = s.noise ? uniform(-s.noise / 2, s.noise / 2) : 0;
    // a weak symbol lies just past the edge from the true rotation, which f_frame follows within about 100
    const int phase_noise = s.edge ? s.edge * (4096 + uniform(150, 400)) : (s.noise ? uniform(-s.noise, s.noise) : 0);
    d.diff_phase = int(wrap_signed(s.sector * 8192 + s.offset + phase_noise, 16));
    d.frequency = s.burst_start ? 0
                                : int(wrap_signed(s.offset + 8192 * s.sector_error + estimate_noise, 16));
    const int sector = ((d.diff_phase - d.frequency + 4096) & 0xFFFF) >> 13;
    d.bits = kSectorToGray[sector];
    detector_margin(d);
    d.timing = uniform(0, 65535);
    d.power = uniform(0, 65535);
    d.power_b = uniform(0, 65535);
    // The weights hold from one burst start of the channel to the next
    if (s.burst_start) burst_weights[channel] = weights_code(uniform(1, 3), uniform(0, 1), uniform(0, 7));
    d.weights = burst_weights[channel];
    return d;
  };

  std::deque<Token> expected[kChannels];
  std::vector<int> expected_events[kChannels];
  std::vector<int> got_events[kChannels];
  // Model view of the frames, for the intent checks
  struct Assembled {
    Token open;
    std::vector<int> bits;
    bool complete = false;
  };
  std::vector<Assembled> assembled[kChannels];
  std::deque<int> intent_at_lock[kChannels];

  uint16_t enable = 0xFFFF;
  int phase = 1;
  build_phase_one(8);

  // Reset
  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  dut->i_ready = 0;
  dut->i_mf_valid = 0;
  dut->i_enable = enable;
  dut->i_sync_threshold = kNormalThreshold;
  dut->i_search_length = kSearchLength;
  dut->i_victim = kVictims;
  dut->i_reference = 0;
  dut->eval();
  for (int n = 0; n < 4; n++) {
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
  }
  dut->i_rst_n = 1;

  int mf_period = 0;
  int periods_seen = 0;
  int mf_samples_in_period = 0;

  // Station time of the first periods, before any decision
  for (uint64_t prefill = 0; periods_seen < kStampPrefill; prefill++) {
    dut->i_station_time = 900000011ull + prefill * 17;
    dut->i_mf_valid = prefill % 45 == 1;
    if (dut->i_mf_valid) {
      if (++mf_samples_in_period == 4) {
        mf_samples_in_period = 0;
        mf_period = (mf_period + 1) & 255;
        reference_table[mf_period] = draw_reference();
        periods_seen++;
      }
      dut->i_mf_period = mf_period;
      model.mf_sample(mf_period, dut->i_station_time);
    }
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
  }
  dut->i_mf_valid = 0;
  bool reference_next = false;
  int referenced_opens = 0;
  int unreferenced_opens = 0;
  int victim_opens = 0;
  int active_checks = 0;
  uint64_t last_accept[kChannels] = {};
  int disable_wait[kChannels] = {};
  int disabled_left[kChannels] = {};
  int offered_while_disabled = 0;
  int run_channel = -1;
  int run_left = 0;
  bool pending_valid = false;
  FsDecision pending;
  Step pending_step;
  int stall_left = 0;
  uint64_t stall_cycles = 0;
  uint64_t back_to_back = 0;
  int last_accept_channel = -1;
  bool last_cycle_accept = false;
  uint64_t tokens_checked = 0;
  uint64_t decisions = 0;
  bool reset_done = false;
  uint64_t reset_cycle = 0;
  int in_reset = 0;
  int false_sync_windows = 0;
  int false_locks = 0;
  int ambiguous_intents = 0;
  bool offer_now = true;
  int offered_first_cycle = 0;
  uint64_t last_any_accept = 0;
  // o_header_due as the control stage must have written it, the decisions on
  // their way there, and what the bit did at the decisions
  bool due_register[kChannels] = {};
  std::vector<InFlight> flight;
  uint16_t disabled_now = 0;
  uint64_t due_checks = 0;
  uint64_t due_high_checks = 0;
  int due_rises = 0;
  int due_held_over_failure = 0;
  int due_cleared_by_lock = 0;
  int due_cleared_by_failure = 0;
  int due_cleared_by_burst_start = 0;

  auto all_scripts_empty = [&]() {
    for (int c = 0; c < kChannels; c++)
      if (!script[c].empty() || disabled_left[c] > 0) return false;
    return true;
  };
  auto all_expected_empty = [&]() {
    for (int c = 0; c < kChannels; c++)
      if (!expected[c].empty()) return false;
    return true;
  };

  auto record_model_output = [&](int channel, int intent) {
    for (const Token &t : model.tokens) {
      expected[channel].push_back(t);
      if (t.kind == kOpen) {
        Assembled a;
        a.open = t;
        assembled[channel].push_back(a);
      } else if (t.kind == kBits && !assembled[channel].empty()) {
        Assembled &a = assembled[channel].back();
        for (int b = t.bit_count - 1; b >= 0; b--) a.bits.push_back((t.bits >> b) & 1);
        if (t.last) a.complete = true;
      }
    }
    for (int e : model.events) expected_events[channel].push_back(e);
    (void)intent;
  };

  // Intent bookkeeping: the frame whose sync ended at a step is matched to the next lock
  std::deque<int> pending_intents[kChannels];

  while (true) {
    if (++cycle > kWatchdogCycles) {
      for (int c = 0; c < kChannels; c++)
        std::printf("channel %d: script %zu expected %zu disabled %d\n", c, script[c].size(),
                    expected[c].size(), disabled_left[c]);
      std::printf("FAIL: watchdog after %llu cycles, phase %d, %d errors\n", (unsigned long long)cycle,
                  phase, failures);
      return 1;
    }

    // Reset in the middle of phase one traffic
    if (!reset_done && cycle == 3000) {
      in_reset = 3;
      reset_done = true;
      reset_cycle = cycle;
    }
    if (in_reset > 0) {
      dut->i_rst_n = 0;
      flight.clear();
      for (bool &due : due_register) due = false;
      if (--in_reset == 0) {
        model.reset();
        bit_true.reset();
        for (int c = 0; c < kChannels; c++) {
          expected[c].clear();
          expected_events[c].clear();
          got_events[c].clear();
          assembled[c].clear();
          // Frames cut by the reset are not checked against the transmitter
          for (int i : pending_intents[c]) intents[i].delivered = true;
          for (int i : intent_at_lock[c])
            if (i >= 0) intents[i].delivered = true;
          pending_intents[c].clear();
          intent_at_lock[c].clear();
          // The rest of each channel's current burst is meaningless after the reset
          while (!script[c].empty() && !script[c].front().burst_start) {
            if (script[c].front().intent >= 0) intents[script[c].front().intent].delivered = true;
            script[c].pop_front();
          }
          disable_wait[c] = 0;
          disabled_left[c] = 0;
        }
        enable = 0xFFFF;
        pending_valid = false;
        run_left = 0;
        offer_now = true;
      }
    } else {
      dut->i_rst_n = 1;
    }

    // Phase change once the pipeline has drained, then the low threshold
    const bool drained = all_scripts_empty() && all_expected_empty() && !pending_valid &&
                         cycle - last_any_accept > 100;
    if (phase == 1 && drained) {
      phase = 2;
      model.threshold = false_sync_threshold;
      bit_true.sync_threshold = false_sync_threshold;
      dut->i_sync_threshold = false_sync_threshold;
      build_phase_two();
    } else if (phase == 2 && drained) {
      break;
    }

    // Matched filter samples and the station time
    dut->i_station_time = 1000000007ull + cycle * 13;
    dut->i_mf_valid = 0;
    if (cycle % 45 == 1) {
      if (++mf_samples_in_period == 4) {
        mf_samples_in_period = 0;
        mf_period = (mf_period + 1) & 255;
        reference_table[mf_period] = draw_reference();
        periods_seen++;
      }
      dut->i_mf_valid = 1;
      dut->i_mf_period = mf_period;
      if (dut->i_rst_n) model.mf_sample(mf_period, dut->i_station_time);
    }

    // Channel disables: wait for the channel's decisions to pass, then disable
    disabled_now = 0;
    for (int c = 0; c < kChannels; c++) {
      if (disabled_left[c] > 0) {
        if (--disabled_left[c] == 0) enable |= uint16_t(1u << c);
      } else if (!script[c].empty() && script[c].front().disable && dut->i_rst_n) {
        if (!(pending_valid && pending.channel == c) && cycle - last_accept[c] > 100) {
          script[c].pop_front();
          enable &= uint16_t(~(1u << c));
          disabled_left[c] = 60;
          model.disable(c);
          std::vector<lrx::FrameToken> dropped;
          lrx::FrameSyncEvents closed;
          bit_true.disable_channel(c, dropped, closed);
          due_register[c] = false;
          disabled_now |= uint16_t(1u << c);
          record_model_output(c, -1);
        }
      }
    }
    dut->i_enable = enable;

    // Now and then a decision of a disabled channel, which must be dropped
    if (!pending_valid && dut->i_rst_n && uniform(0, 7) == 0) {
      for (int c = 0; c < kChannels; c++) {
        if (disabled_left[c] > 10) {
          Step s;
          s.sector = uniform(0, 7);
          pending_step = s;
          pending = make_decision(c, s, mf_period);
          pending_valid = true;
          offered_while_disabled++;
          break;
        }
      }
    }

    // Source: runs of one channel back to back, or random channels
    if (!pending_valid && dut->i_rst_n && (offer_now || uniform(0, 99) < 80)) {
      if (offer_now) offered_first_cycle++;
      offer_now = false;
      if (run_left == 0 || run_channel < 0 || script[run_channel].empty() ||
          script[run_channel].front().disable) {
        std::vector<int> ready;
        for (int c = 0; c < kChannels; c++)
          if (!script[c].empty() && !script[c].front().disable && disabled_left[c] == 0) ready.push_back(c);
        if (!ready.empty()) {
          run_channel = ready[uniform(0, int(ready.size()) - 1)];
          run_left = uniform(0, 3) == 0 ? uniform(2, 30) : 1;
        } else {
          run_channel = -1;
        }
      }
      if (run_channel >= 0 && !script[run_channel].empty() && !script[run_channel].front().disable) {
        pending_step = script[run_channel].front();
        script[run_channel].pop_front();
        // Only periods whose first sample has been seen
        const int lag = std::min(uniform(0, 5), periods_seen);
        pending = make_decision(run_channel, pending_step, (mf_period - lag) & 255);
        pending_valid = true;
        run_left--;
      }
    }
    dut->i_valid = pending_valid && dut->i_rst_n;
    if (pending_valid) pack_decision(dut->i_decision, pending);

    // Sink: random backpressure and some long stalls
    if (stall_left > 0) {
      stall_left--;
      dut->i_ready = 0;
    } else {
      if (uniform(0, 999) == 0) stall_left = uniform(20, 80);
      dut->i_ready = uniform(0, 99) < 75;
    }
    // The canceller answers the reference read of the previous cycle
    dut->i_reference = reference_next;
    dut->eval();
    reference_next = (reference_table[dut->o_reference_period] >> dut->o_reference_channel) & 1;

    // Searching or open, once the channel's decisions have passed the pipeline
    if (dut->i_rst_n) {
      for (int c = 0; c < kChannels; c++) {
        if (!(enable >> c & 1) || cycle - last_accept[c] < 150 || (pending_valid && pending.channel == c))
          continue;
        active_checks++;
        if (bool(dut->o_frame_active >> c & 1) != model.frame_active(c) ||
            bool(dut->o_frame_open >> c & 1) != model.frame_open(c)) {
          fail("channel " + std::to_string(c) + " active " + std::to_string(dut->o_frame_active >> c & 1) +
               " open " + std::to_string(dut->o_frame_open >> c & 1) + ", model active " +
               std::to_string(int(model.frame_active(c))) + " open " + std::to_string(int(model.frame_open(c))));
        }
      }
    }

    // o_header_due against the bit-true model. The control stage writes the
    // bit, so it shows from the cycle after the decision's control stage,
    // which is 8 pipeline moves after the decision was taken. A channel
    // disabled in this cycle is left out, and from the next cycle on it must
    // read 0.
    if (dut->i_rst_n) {
      for (int c = 0; c < kChannels; c++) {
        if (disabled_now >> c & 1) continue;
        const bool rtl = dut->o_header_due >> c & 1;
        due_checks++;
        due_high_checks += rtl;
        if (rtl != due_register[c]) {
          fail("channel " + std::to_string(c) + " o_header_due " + std::to_string(rtl) + ", bit-true model " +
               std::to_string(int(due_register[c])));
        }
      }
      if (dut->o_ready) {
        for (auto it = flight.begin(); it != flight.end();) {
          if (it->moves == 8) {
            due_register[it->channel] = it->due;
            it = flight.erase(it);
          } else {
            ++it;
          }
        }
      }
    }

    const bool in_fire = dut->i_rst_n && dut->i_valid && dut->o_ready;
    const bool out_fire = dut->i_rst_n && dut->o_valid && dut->i_ready;
    if (dut->i_rst_n && dut->o_valid && !dut->i_ready) stall_cycles++;

    if (out_fire) {
      const Token got = normalize(unpack_token(dut->o_token));
      if (expected[got.channel].empty()) {
        fail("unexpected token " + describe(got));
      } else {
        const Token want = normalize(expected[got.channel].front());
        expected[got.channel].pop_front();
        tokens_checked++;
        if (!(got == want)) fail("token mismatch, got " + describe(got) + " want " + describe(want));
        if (want.kind == kOpen) {
          (want.reference ? referenced_opens : unreferenced_opens)++;
          if (kVictims >> want.channel & 1) victim_opens++;
        }
      }
    }

    // Events, in a fixed order within a cycle
    if (dut->i_rst_n) {
      const uint8_t ports[5] = {dut->o_crc_failure, dut->o_candidate_overflow, dut->o_sync_lock,
                                dut->o_aborted_frame, dut->o_release};
      for (int e = 0; e < 5; e++) {
        if (ports[e] & 0x10 && trace)
          std::printf("trace %llu: rtl event %d ch %d\n", (unsigned long long)cycle, e, ports[e] & 15);
        if (ports[e] & 0x10) got_events[ports[e] & 15].push_back(e);
      }
    }

    if (in_fire) {
      const int c = pending.channel;
      if (enable & (1u << c)) {
        decisions++;
        if (last_cycle_accept && last_accept_channel == c) back_to_back++;
        last_accept[c] = cycle;
        last_any_accept = cycle;
        model.process(pending);
        const bool due_before = bit_true.header_due(c);
        std::vector<lrx::FrameToken> bit_true_tokens;
        lrx::FrameSyncEvents bit_true_raised;
        bit_true.push(bit_true_decision(pending), bit_true_tokens, bit_true_raised,
                      model.reference_flag(c, (pending.period - kReferenceLag) & 255));
        const bool due_after = bit_true.header_due(c);
        std::vector<int> raised = model.events;
        std::sort(raised.begin(), raised.end());
        if (raised != bit_true_events(bit_true_raised))
          fail("channel " + std::to_string(c) + ": the bit-true model's events differ from the reference's");
        flight.push_back({c, due_after, 0});
        due_rises += due_after && !due_before;
        if (due_before) {
          due_held_over_failure += bit_true_raised.crc_failure && due_after;
          due_cleared_by_failure += bit_true_raised.crc_failure && !due_after;
          due_cleared_by_lock += bit_true_raised.lock;
          due_cleared_by_burst_start += pending.burst_start;
        }
        if (pending_step.watch_candidate && model.last_candidate) false_sync_windows++;
        if (pending_step.intent >= 0) pending_intents[c].push_back(pending_step.intent);
        for (int e : model.events) {
          if (e == kLock && pending_step.false_check && !pending_intents[c].empty()) {
            // The early header passed. It is not strong, so only a header whose CRC holds as decided can
            // pass, and its length field comes from the sync word and is always valid. The true frame is lost
            // with it.
            IntendedFrame &f = intents[pending_intents[c].front()];
            f.delivered = true;
            f.false_sync_seen = true;
            false_locks++;
            intent_at_lock[c].push_back(-1);
            pending_intents[c].pop_front();
          } else if (e == kLock) {
            // The lock belongs to the frame whose sync came first and is still waiting
            if (!pending_intents[c].empty()) {
              intent_at_lock[c].push_back(pending_intents[c].front());
              pending_intents[c].pop_front();
            } else {
              intent_at_lock[c].push_back(-1);
            }
          }
          if (e == kCrcFailure && !pending_intents[c].empty()) {
            IntendedFrame &f = intents[pending_intents[c].front()];
            if (f.in_false_sync_phase) f.false_sync_seen = true;
          }
        }
        if (pending_step.true_check && model.last_checked && !model.last_check.pass &&
            !pending_intents[c].empty()) {
          // Two errors whose syndrome a second pair also matches are refused, about once in 700 such
          // headers. Any other refusal of an intended frame is an error of the reference.
          intents[pending_intents[c].front()].delivered = true;
          pending_intents[c].pop_front();
          if (model.last_check.passing >= 2) {
            ambiguous_intents++;
          } else {
            fail("intended frame refused on channel " + std::to_string(c));
          }
        }
        if (trace)
          for (int e : model.events)
            std::printf("trace %llu: model event %d ch %d\n", (unsigned long long)cycle, e, c);
        record_model_output(c, -1);
      }
      last_accept_channel = c;
      pending_valid = false;
    }
    last_cycle_accept = in_fire;
    if (dut->i_rst_n && dut->o_ready)
      for (InFlight &f : flight) f.moves++;

    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
  }

  // Events per channel, in order
  for (int c = 0; c < kChannels; c++) {
    if (got_events[c] != expected_events[c]) {
      fail("event sequence differs on channel " + std::to_string(c) + ": got " +
           std::to_string(got_events[c].size()) + " events, want " +
           std::to_string(expected_events[c].size()));
    }
  }
  int event_totals[5] = {};
  for (int c = 0; c < kChannels; c++)
    for (int e : expected_events[c]) event_totals[e]++;

  // The model's frames against the intended frames (after the reset)
  int intended_checked = 0;
  int delivered = 0;
  int false_sync_frames = 0;
  for (int c = 0; c < kChannels; c++) {
    size_t lock_index = 0;
    for (const Assembled &a : assembled[c]) {
      const int intent = lock_index < intent_at_lock[c].size() ? intent_at_lock[c][lock_index] : -1;
      lock_index++;
      if (intent < 0) continue;
      IntendedFrame &f = intents[intent];
      if (f.delivered) continue;
      f.delivered = true;
      delivered++;
      if (!a.complete) {
        fail("intended frame not complete on channel " + std::to_string(c) + ": length " +
             std::to_string(a.open.length) + "/" + std::to_string(f.length) + " weak " +
             std::to_string(f.weak_errors) + " bits " + std::to_string(a.bits.size()));
        continue;
      }
      if (a.open.length != f.length || a.open.frame_type != f.frame_type ||
          a.open.frame_sequence != f.frame_sequence || a.bits != f.payload) {
        fail("frame content differs from the transmitted frame on channel " + std::to_string(c) +
             ": length " + std::to_string(a.open.length) + "/" + std::to_string(f.length) +
             " type " + std::to_string(a.open.frame_type) + "/" + std::to_string(f.frame_type) +
             " sequence " + std::to_string(a.open.frame_sequence) + "/" +
             std::to_string(f.frame_sequence) + " bits " + std::to_string(a.bits.size()) + "/" +
             std::to_string(f.payload.size()) + " weak " + std::to_string(f.weak_errors));
      }
      const int error = int(wrap_signed(a.open.frequency - f.offset, 16));
      if (std::abs(error) > 400) {
        fail("frame frequency " + std::to_string(a.open.frequency) + " for offset " +
             std::to_string(f.offset));
      }
      if (f.in_false_sync_phase) {
        false_sync_frames++;
        if (!f.false_sync_seen) fail("no failed candidate ahead of the true sync on channel " + std::to_string(c));
      }
    }
  }
  for (const IntendedFrame &f : intents) {
    if (!f.delivered) {
      intended_checked++;
      fail("intended frame on channel " + std::to_string(f.channel) + " length " +
           std::to_string(f.length) + " was not delivered");
    }
  }

  std::printf("frame_sync: %llu decisions, %llu tokens checked, %llu back-to-back same-channel, "
              "%llu stall cycles, %d decisions of disabled channels offered, %llu cycles\n",
              (unsigned long long)decisions, (unsigned long long)tokens_checked,
              (unsigned long long)back_to_back, (unsigned long long)stall_cycles,
              offered_while_disabled, (unsigned long long)cycle);
  std::printf("frame_sync: scenarios frame %d, two frames %d, bad header %d, bad length %d, "
              "abort %d, disable %d, no frame %d, long frame %d, weak header symbols %d, noisy header %d\n",
              scenario_count[0], scenario_count[1], scenario_count[2], scenario_count[3],
              scenario_count[4], scenario_count[5], scenario_count[6], scenario_count[7],
              scenario_count[8], scenario_count[9]);
  std::printf("frame_sync: %d locks through second choices, %d of them a pair and %d a triple, %d refused as "
              "ambiguous, %d refused for their length, %d refused as not strong, %d checks with symbol 13 "
              "ineligible\n",
              model.retries_taken, model.pairs_taken, model.triples_taken, model.refused_ambiguous,
              model.refused_length, model.refused_weak, model.ineligible_checks);
  if (model.retries_taken == 0) fail("no header was recovered by a second choice");
  if (model.pairs_taken == 0) fail("no header was recovered by a pair of second choices");
  if (model.triples_taken == 0) fail("no header was recovered by a triple of the weakest symbols");
  if (model.ineligible_checks == 0) fail("symbol 13 was never ineligible");
  std::printf("frame_sync: events crc_failure %d, candidate_overflow %d, sync_lock %d, "
              "aborted_frame %d, release %d\n",
              event_totals[0], event_totals[1], event_totals[2], event_totals[3], event_totals[4]);
  std::printf("frame_sync: %d intended frames delivered and checked against the transmitter, "
              "%d behind a false sync (%d early candidates seen, %d of them locked), %d refused as ambiguous\n",
              delivered, false_sync_frames, false_sync_windows, false_locks, ambiguous_intents);
  std::printf("frame_sync: %d frames opened with the reference flag and %d without, %d on victims, "
              "searching and open state compared in %d channel cycles\n",
              referenced_opens, unreferenced_opens, victim_opens, active_checks);
  std::printf("frame_sync: o_header_due compared in %llu channel cycles, high in %llu; it rose %d times, stayed "
              "up over %d failed checks and was cleared by %d failed checks, %d locks and %d burst starts\n",
              (unsigned long long)due_checks, (unsigned long long)due_high_checks, due_rises,
              due_held_over_failure, due_cleared_by_failure, due_cleared_by_lock, due_cleared_by_burst_start);
  if (due_high_checks == 0 || due_rises == 0) fail("o_header_due was never high");
  if (due_cleared_by_lock == 0) fail("no lock cleared o_header_due");
  if (due_cleared_by_failure == 0) fail("no failed check cleared o_header_due");
  (void)intended_checked;
  (void)reset_cycle;
  if (referenced_opens == 0 || unreferenced_opens == 0) fail("the reference flag of a frame did not take both values");
  if (victim_opens == 0) fail("no frame opened on a victim");
  if (active_checks == 0) fail("the searching and open state was never compared");

  if (!reset_done) fail("reset in mid-traffic did not happen");
  if (offered_first_cycle != 2) fail("no decision in the first cycle after each reset");
  if (back_to_back < 500) fail("too few back-to-back same-channel decisions");
  if (stall_cycles < 1000) fail("too little backpressure");
  if (offered_while_disabled == 0) fail("no decision of a disabled channel was offered");
  if (false_sync_frames + false_locks < kChannels) fail("too few frames behind a false sync");
  if (false_locks > 2) fail(std::to_string(false_locks) + " locks on the false candidate ahead of the sync word");
  if (ambiguous_intents > 2) fail(std::to_string(ambiguous_intents) + " intended frames refused as ambiguous");
  if (false_sync_windows < kChannels) fail("the early false candidate did not appear");
  for (int e = 0; e < 5; e++)
    if (event_totals[e] == 0) fail("event kind " + std::to_string(e) + " never raised");
  dut->final();
  if (failures) {
    std::printf("FAIL: %d errors\n", failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
