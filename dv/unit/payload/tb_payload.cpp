// Payload unit test: frames built from the frame format, records checked per channel

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_payload_top.h"
#include "gf256.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 16;
constexpr int kRsK = 249;
constexpr int kParity = 6;
constexpr int kKindOpen = 0, kKindBits = 1, kKindAbort = 2;
constexpr int kRecordOpen = 0, kRecordData = 1, kRecordClose = 2;
constexpr int kStatusOk = 0, kStatusAborted = 1, kStatusOverrun = 2;
constexpr int kRelMax = 15;
constexpr int kErasureMax = 5;

std::mt19937_64 rng(0x9a71'0ad5u);
int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int percent) { return rand_int(0, 99) < percent; }

int errors_total = 0;
void error(const char* fmt, int a = 0, int b = 0, int c = 0, int d = 0, int e = 0) {
  errors_total++;
  if (errors_total <= 30) {
    std::printf("ERROR: ");
    std::printf(fmt, a, b, c, d, e);
    std::printf("\n");
  }
}

struct Token {
  int kind = kKindBits;
  int bit_count = 0;
  int bits = 0;
  int reliability = 0;  // four bits a bit, reliability[k] for bits[k]
  int last = 0;
};

// Erasure settings as the channel takes them with its FRAME_OPEN
struct Settings {
  bool enable = false;
  int threshold = 4;
  int max = 5;
};

// Job fields of one codeword
struct JobFields {
  int length = 0;
  bool enable = false;
  int count = 0;
  int position[kErasureMax] = {};
};

// Cases the erasure checks must see at least once
struct ErasureCoverage {
  int spanning_weak = 0;     // a weak bit in a token that completes one byte and starts the next
  int ties = 0;              // two listed candidates of equal reliability
  int boundary = 0;          // a byte of reliability exactly T, left out
  int overflow = 0;          // more candidates than F
  int full = 0;              // a job with F candidates
  int parity = 0;            // a candidate on a parity byte
  int jobs_checked = 0;
  int jobs_with_candidates = 0;
  int changed_in_frame = 0;  // settings changed while a frame was being written
  int back_to_back = 0;      // tokens of one channel in consecutive cycles
  int five_corrections = 0;
  int zero_values = 0;
  int parity_corrections = 0;
  int errata_results = 0;
  int conflict_results = 0;
} cover;

struct Beat {
  int offset, first, last, final_codeword, strobe;
  uint8_t data[16];
};

enum class ErrorMode { kNone, kRandom, kMustFail };

struct Frame {
  int id = 0;
  int channel = 0;
  int length = 0, type = 0, sequence = 0;
  uint64_t time = 0;
  int timing = 0, frequency = 0, power = 0, power_b = 0, weights = 0;
  int reference = 0;
  std::vector<std::vector<Beat>> beats;  // per codeword
  std::vector<int> corrections;          // per codeword, 0 when failed
  std::vector<bool> fails;
  std::vector<Token> tokens;             // OPEN, bits, maybe ABORT
  std::vector<int> bit_reliability;      // per coded bit
  std::vector<std::vector<uint8_t>> received;  // per codeword, n bytes as sent
  std::vector<bool> errata;              // per codeword, corrected by the errata decode
  std::vector<bool> conflict;            // per codeword, failed by a conflict
  Settings settings;                     // taken with the OPEN
  bool tb_aborted = false;
  int complete_at_abort = 0;  // codewords fully sent before the abort
};

// Scrambler of the frame format, one bit at a time
struct Scrambler {
  uint32_t s;
  explicit Scrambler(uint32_t seed) : s(seed) {}
  int next() {
    int f = ((s >> 14) ^ (s >> 13)) & 1;
    s = ((s << 1) | f) & 0x7FFF;
    return f;
  }
};

std::vector<Beat> codeword_beats(int index, int k, const std::vector<uint8_t>& data, bool final_codeword) {
  int base = 32 + 249 * index;
  int shift = base % 16;
  int count = (shift + k + 15) / 16;
  std::vector<Beat> beats;
  for (int j = 0; j < count; j++) {
    Beat beat{};
    beat.offset = base - shift + 16 * j;
    beat.first = j == 0;
    beat.last = j == count - 1;
    beat.final_codeword = final_codeword;
    for (int lane = 0; lane < 16; lane++) {
      int b = 16 * j + lane - shift;
      if (b >= 0 && b < k) {
        beat.strobe |= 1 << lane;
        beat.data[lane] = data[b];
      } else {
        beat.data[lane] = 0;
      }
    }
    beats.push_back(beat);
  }
  return beats;
}

// Four errors whose values make S3 = S4 = S5 = 0
std::vector<std::pair<int, uint8_t>> four_error_pattern(int n) {
  const gf256::Field& f = gf256::field();
  while (true) {
    std::set<int> chosen;
    while (chosen.size() < 4) chosen.insert(rand_int(0, n - 1));
    std::vector<int> pos(chosen.begin(), chosen.end());
    uint8_t y0 = static_cast<uint8_t>(rand_int(1, 255));
    std::vector<std::vector<uint8_t>> m(3, std::vector<uint8_t>(4));
    for (int row = 0; row < 3; row++) {
      int j = row + 3;
      for (int c = 0; c < 3; c++) m[row][c] = f.pow_alpha((n - 1 - pos[c + 1]) * j);
      m[row][3] = f.mul(y0, f.pow_alpha((n - 1 - pos[0]) * j));
    }
    std::vector<uint8_t> y;
    if (!gf256::solve(m, y) || !y[0] || !y[1] || !y[2]) continue;
    return {{pos[0], y0}, {pos[1], y[0]}, {pos[2], y[1]}, {pos[3], y[2]}};
  }
}

int next_frame_id = 0;

Frame make_frame(int channel, int length, int error_percent, int fail_percent, int weak_percent = 3) {
  Frame fr;
  fr.id = next_frame_id++;
  fr.channel = channel;
  fr.length = length;
  fr.type = rand_int(0, 15);
  fr.sequence = fr.id & 0xFF;
  fr.time = (static_cast<uint64_t>(rand_int(0, 0x7FFFFFFF)) << 32) | static_cast<uint32_t>(fr.id);
  fr.timing = rand_int(0, 65535);
  fr.frequency = rand_int(0, 65535);
  fr.power = rand_int(0, 65535);
  fr.power_b = rand_int(0, 65535);
  fr.weights = rand_int(0, 63);  // weights_t as packed: mask 2, shifted 1, shift 3
  fr.reference = rand_int(0, 1);

  std::vector<uint8_t> payload(length);
  for (auto& b : payload) b = static_cast<uint8_t>(rand_int(0, 255));
  std::vector<uint8_t> coded;
  int codewords = (length + kRsK - 1) / kRsK;
  for (int i = 0; i < codewords; i++) {
    int k = std::min(kRsK, length - kRsK * i);
    std::vector<uint8_t> data(payload.begin() + kRsK * i, payload.begin() + kRsK * i + k);
    std::vector<uint8_t> word = gf256::encode(data);
    int n = k + kParity;
    ErrorMode mode = chance(fail_percent) ? ErrorMode::kMustFail
                     : chance(error_percent) ? ErrorMode::kRandom
                                             : ErrorMode::kNone;
    int corrections = 0;
    bool fail = false;
    if (mode == ErrorMode::kRandom) {
      std::set<int> pos;
      int count = rand_int(1, 3);
      while (static_cast<int>(pos.size()) < count) pos.insert(rand_int(0, n - 1));
      for (int p : pos) word[p] ^= static_cast<uint8_t>(rand_int(1, 255));
      corrections = count;
    } else if (mode == ErrorMode::kMustFail) {
      for (auto& e : four_error_pattern(n)) word[e.first] ^= e.second;
      fail = true;
    }
    std::vector<uint8_t> shown = fail ? std::vector<uint8_t>(word.begin(), word.begin() + k) : data;
    fr.beats.push_back(codeword_beats(i, k, shown, i == codewords - 1));
    fr.corrections.push_back(corrections);
    fr.fails.push_back(fail);
    fr.errata.push_back(false);
    fr.conflict.push_back(false);
    fr.received.push_back(word);
    coded.insert(coded.end(), word.begin(), word.end());
  }

  // Scrambled bit stream, cut into tokens of 1 to 3 bits
  Scrambler scrambler(0x4000 | (fr.type << 8) | fr.sequence);
  std::vector<int> bits;
  for (uint8_t byte : coded) {
    for (int i = 7; i >= 0; i--) bits.push_back(((byte >> i) & 1) ^ scrambler.next());
  }
  for (size_t i = 0; i < bits.size(); i++) {
    fr.bit_reliability.push_back(chance(weak_percent) ? rand_int(0, kRelMax) : kRelMax);
  }
  Token open;
  open.kind = kKindOpen;
  fr.tokens.push_back(open);
  size_t at = 0;
  while (at < bits.size()) {
    int count = std::min<int>(rand_int(1, 3), static_cast<int>(bits.size() - at));
    Token t;
    t.kind = kKindBits;
    t.bit_count = count;
    bool weak = false;
    for (int i = 0; i < count; i++) {
      t.bits = (t.bits << 1) | bits[at + i];
      t.reliability |= fr.bit_reliability[at + i] << (4 * (count - 1 - i));
      weak = weak || fr.bit_reliability[at + i] < kRelMax;
    }
    if (weak && (at / 8) != ((at + count - 1) / 8)) cover.spanning_weak++;
    at += count;
    t.last = at == bits.size();
    fr.tokens.push_back(t);
  }
  return fr;
}

void abort_frame_at(Frame& fr, size_t token_index) {
  int bits = 0;
  for (size_t i = 1; i < token_index; i++) bits += fr.tokens[i].bit_count;
  int bytes = bits / 8;
  for (size_t i = 0; i < fr.beats.size(); i++) {
    int n = std::min(kRsK, fr.length - kRsK * static_cast<int>(i)) + kParity;
    if (bytes < n) break;
    bytes -= n;
    fr.complete_at_abort++;
  }
  fr.tokens.resize(token_index);
  Token abort;
  abort.kind = kKindAbort;
  fr.tokens.push_back(abort);
  fr.tb_aborted = true;
}

// A frame cut short by a FRAME_BITS token with last set, which the unit closes
// as aborted like a FRAME_ABORT
void truncate_frame_at(Frame& fr, size_t token_index) {
  abort_frame_at(fr, token_index);
  fr.tokens.pop_back();
  fr.tokens.back().last = 1;
}

// Index of the first token after the first codeword
size_t token_after_first_codeword(const Frame& fr) {
  int bits = 0;
  for (size_t i = 1; i < fr.tokens.size(); i++) {
    bits += fr.tokens[i].bit_count;
    if (bits >= 8 * (kRsK + kParity)) return i + 1;
  }
  return fr.tokens.size() - 1;
}

// Erasure candidates of a codeword, written from the rule: the bytes of
// reliability below T, least reliable first and earlier first among equals,
// at most F of them. A byte's reliability is the least of its eight bits.
JobFields expected_job(const Frame& fr, size_t codeword, const Settings& set) {
  JobFields job;
  int first_bit = 0;
  for (size_t i = 0; i < codeword; i++) first_bit += 8 * static_cast<int>(fr.received[i].size());
  int n = static_cast<int>(fr.received[codeword].size());
  job.length = n;
  job.enable = set.enable;
  if (!set.enable) return job;
  std::vector<std::pair<int, int>> candidates;  // (reliability, byte)
  for (int byte = 0; byte < n; byte++) {
    int r = kRelMax;
    for (int b = 0; b < 8; b++) r = std::min(r, fr.bit_reliability[first_bit + 8 * byte + b]);
    if (r < set.threshold) candidates.push_back({r, byte});
    if (r == set.threshold) cover.boundary++;
  }
  std::sort(candidates.begin(), candidates.end());
  if (static_cast<int>(candidates.size()) > set.max) cover.overflow++;
  job.count = std::min<int>(set.max, static_cast<int>(candidates.size()));
  for (int i = 0; i < job.count; i++) {
    job.position[i] = candidates[i].second;
    if (candidates[i].second >= n - kParity) cover.parity++;
    if (i > 0 && candidates[i].first == candidates[i - 1].first) cover.ties++;
  }
  if (job.count == set.max) cover.full++;
  return job;
}

int dropped_after_abort = 0;

// Token reliability fields from the frame's bit reliabilities
void retoken(Frame& fr) {
  size_t at = 0;
  for (Token& t : fr.tokens) {
    if (t.kind != kKindBits) continue;
    t.reliability = 0;
    for (int i = 0; i < t.bit_count; i++) t.reliability |= fr.bit_reliability[at + i] << (4 * (t.bit_count - 1 - i));
    at += t.bit_count;
  }
}

// A result as the decoder could return it: errors-only or errata
// corrections, a failure or a conflict, with positions on parity bytes and
// zero values now and then. The frame's expected beats follow from it.
struct InjectedResult {
  int channel = 0, half = 0, final_codeword = 0;
  int failed = 0, errata = 0, conflict = 0, count = 0;
  int position[kErasureMax] = {};
  int value[kErasureMax] = {};
};

InjectedResult make_result(Frame& fr, size_t codeword) {
  InjectedResult res;
  const std::vector<uint8_t>& word = fr.received[codeword];
  int n = static_cast<int>(word.size());
  int k = n - kParity;
  int kind = rand_int(0, 99);
  bool errata = kind < 45;
  bool errors_only = kind >= 45 && kind < 70;
  bool conflict = kind >= 70 && kind < 85;
  int count = errata ? (chance(35) ? kErasureMax : rand_int(0, kErasureMax)) : errors_only ? rand_int(0, 3)
                                                                             : rand_int(0, kErasureMax);
  count = std::min(count, n);
  std::set<int> chosen;
  while (static_cast<int>(chosen.size()) < count) {
    chosen.insert(chance(30) ? rand_int(k, n - 1) : rand_int(0, n - 1));
  }
  int slot = 0;
  for (int p : chosen) {
    res.position[slot] = p;
    res.value[slot] = (errata && chance(25)) ? 0 : rand_int(1, 255);
    slot++;
  }
  res.count = count;
  res.failed = !(errata || errors_only);
  res.errata = errata;
  res.conflict = conflict;

  std::vector<uint8_t> shown(word.begin(), word.begin() + k);
  int corrections = 0;
  if (!res.failed) {
    for (int i = 0; i < count; i++) {
      if (res.position[i] < k) shown[res.position[i]] ^= static_cast<uint8_t>(res.value[i]);
      if (res.value[i] != 0) corrections++;
      if (res.value[i] == 0) cover.zero_values++;
      if (res.position[i] >= k) cover.parity_corrections++;
    }
    if (count == kErasureMax) cover.five_corrections++;
  }
  if (errata) cover.errata_results++;
  if (conflict) cover.conflict_results++;
  fr.beats[codeword] = codeword_beats(static_cast<int>(codeword), k, shown, codeword + 1 == fr.beats.size());
  fr.corrections[codeword] = corrections;
  fr.fails[codeword] = res.failed;
  fr.errata[codeword] = errata;
  fr.conflict[codeword] = conflict;
  return res;
}

// Checker state per channel
struct ChannelCheck {
  std::deque<Frame*> sent;  // OPEN accepted, not matched yet
  Frame* current = nullptr;
  size_t codeword = 0;
  size_t beat = 0;
  int corrected = 0;
  int failed_map = 0;
  int refused = 0;
  int overrun_closes = 0;
  int overrun_events = 0;
  int failed_events = 0;
  int failed_drained = 0;
  int errata_events = 0;
  int errata_drained = 0;
  int conflict_events = 0;
  int conflict_drained = 0;
  bool errata_seen = false;
  bool conflict_seen = false;
  std::deque<std::pair<Frame*, size_t>> jobs;  // expected jobs in push order
  int closes_ok = 0;
  int closes_aborted = 0;
  bool closed_last = true;  // last matched record is closed
};

struct Scoreboard {
  ChannelCheck channel[kChannels];
  int burst_channel = -1;
  int records = 0;
  int beats = 0;
  int reference_opens[2] = {0, 0};
  bool allow_overrun = false;

  void reset() {
    for (auto& c : channel) {
      c = ChannelCheck();
    }
    burst_channel = -1;
  }
};

struct Record {
  int kind, channel, offset, first, last, final_codeword, strobe, status, corrected, failed, errata, conflict;
  uint8_t data[16];
  uint64_t time;
  int length, type, sequence, timing, frequency, power, power_b, weights, reference;
};

void check_record(Scoreboard& sb, const Record& r) {
  ChannelCheck& c = sb.channel[r.channel];
  sb.records++;
  if (r.kind == kRecordOpen) {
    if (c.current) {
      error("channel %d: OPEN while a record is open", r.channel);
      return;
    }
    // Frames before the matching one were refused
    while (!c.sent.empty() && c.sent.front()->sequence != r.sequence) {
      c.sent.pop_front();
      c.refused++;
    }
    if (c.sent.empty()) {
      error("channel %d: OPEN with sequence %d matches no frame", r.channel, r.sequence);
      return;
    }
    Frame* fr = c.sent.front();
    c.sent.pop_front();
    if (r.time != fr->time || r.length != fr->length || r.type != fr->type || r.timing != fr->timing ||
        r.frequency != fr->frequency || r.power != fr->power || r.power_b != fr->power_b ||
        r.weights != fr->weights || r.reference != fr->reference) {
      error("channel %d: OPEN header differs for frame %d", r.channel, fr->id);
    }
    sb.reference_opens[r.reference ? 1 : 0]++;
    c.current = fr;
    c.codeword = 0;
    c.beat = 0;
    c.corrected = 0;
    c.failed_map = 0;
    c.errata_seen = false;
    c.conflict_seen = false;
    if (r.errata || r.conflict) error("channel %d: OPEN with status bits", r.channel);
    return;
  }
  if (!c.current) {
    error("channel %d: record kind %d outside an open record", r.channel, r.kind);
    return;
  }
  Frame* fr = c.current;
  if (r.kind == kRecordData) {
    sb.beats++;
    if (sb.burst_channel >= 0 && sb.burst_channel != r.channel) {
      error("channel %d: data inside a burst of channel %d", r.channel, sb.burst_channel);
    }
    if (c.codeword >= fr->beats.size()) {
      error("channel %d: data beyond the last codeword of frame %d", r.channel, fr->id);
      return;
    }
    const Beat& want = fr->beats[c.codeword][c.beat];
    bool same = r.offset == want.offset && r.first == want.first && r.last == want.last &&
                r.final_codeword == want.final_codeword && r.strobe == want.strobe;
    for (int i = 0; i < 16; i++) same = same && r.data[i] == want.data[i];
    if (!same) {
      error("channel %d: beat %d of codeword %d differs (offset %d)", r.channel, static_cast<int>(c.beat),
            static_cast<int>(c.codeword), r.offset);
    }
    if (r.errata || r.conflict) error("channel %d: data beat with status bits", r.channel);
    if (c.beat == 0) {
      if (fr->fails[c.codeword]) {
        c.failed_map |= 1 << c.codeword;
        c.failed_drained++;
      } else {
        c.corrected += fr->corrections[c.codeword];
      }
      if (fr->errata[c.codeword]) {
        c.errata_seen = true;
        c.errata_drained++;
      }
      if (fr->conflict[c.codeword]) {
        c.conflict_seen = true;
        c.conflict_drained++;
      }
    }
    sb.burst_channel = r.last ? -1 : r.channel;
    c.beat++;
    if (c.beat == fr->beats[c.codeword].size()) {
      c.beat = 0;
      c.codeword++;
    }
    return;
  }
  // Close
  if (c.beat != 0) error("channel %d: CLOSE inside a codeword", r.channel);
  if (r.corrected != c.corrected || r.failed != c.failed_map) {
    error("channel %d: CLOSE counts %d/%x, expected %d/%x", r.channel, r.corrected, r.failed, c.corrected);
  }
  if (r.errata != static_cast<int>(c.errata_seen) || r.conflict != static_cast<int>(c.conflict_seen)) {
    error("channel %d: CLOSE errata/conflict %d/%d, expected %d/%d", r.channel, r.errata, r.conflict, c.errata_seen,
          c.conflict_seen);
  }
  switch (r.status) {
    case kStatusOk:
      c.closes_ok++;
      if (fr->tb_aborted || c.codeword != fr->beats.size()) {
        error("channel %d: OK close of frame %d after %d codewords", r.channel, fr->id, static_cast<int>(c.codeword));
      }
      break;
    case kStatusAborted:
      c.closes_aborted++;
      if (!fr->tb_aborted) error("channel %d: aborted close of frame %d that was not aborted", r.channel, fr->id);
      if (static_cast<int>(c.codeword) < fr->complete_at_abort) dropped_after_abort++;
      break;
    case kStatusOverrun:
      c.overrun_closes++;
      if (!sb.allow_overrun) error("channel %d: overrun close of frame %d", r.channel, fr->id);
      break;
    default:
      error("channel %d: bad close status %d", r.channel, r.status);
  }
  c.current = nullptr;
}

// Testbench driver
struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_payload_top> dut;
  Scoreboard sb;
  uint64_t cycle = 0;
  uint64_t watchdog = 6000000;

  std::deque<Frame> storage;
  std::deque<Frame*> pending[kChannels];  // frames to send per channel
  size_t token_index[kChannels] = {};
  bool gate_open = true;                  // next OPEN waits for the previous CLOSE
  int token_percent = 100;
  int ready_percent = 100;
  bool presenting = false;
  int present_channel = -1;

  // Erasure settings on the inputs, changed now and then
  Settings cfg;
  int cfg_change_percent = 0;
  bool random_settings = false;
  bool change_after_open = false;  // the OPEN's own settings must stick
  bool check_jobs = true;

  // Testbench in place of the decoder
  bool inject = false;
  int job_ready_percent = 100;
  int result_percent = 100;
  std::deque<InjectedResult> results;
  bool result_presenting = false;
  int last_accept_channel = -1;
  uint64_t last_accept_cycle = 0;

  // Measurements
  uint64_t last_token_cycle[kChannels] = {};
  int64_t last_beat_latency[kChannels] = {};
  int job_fires = 0;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vtb_payload_top(context.get()));
  }

  bool channel_can_send(int ch) {
    if (pending[ch].empty()) return false;
    Frame* fr = pending[ch].front();
    if (token_index[ch] == 0 && gate_open) {
      // Previous record of the channel must be closed on the output
      ChannelCheck& c = sb.channel[ch];
      if (c.current || !c.sent.empty()) return false;
    }
    (void)fr;
    return true;
  }

  void change_settings() {
    if (random_settings && (change_after_open || chance(cfg_change_percent))) {
      change_after_open = false;
      cfg.enable = chance(80);
      cfg.threshold = chance(20) ? rand_int(0, kRelMax) : rand_int(3, 9);
      cfg.max = rand_int(1, kErasureMax);
      for (int ch = 0; ch < kChannels; ch++) {
        if (token_index[ch] != 0) {
          cover.changed_in_frame++;
          break;
        }
      }
    }
  }

  void drive_decoder() {
    dut->i_inject = inject;
    dut->i_inject_job_ready = inject && chance(job_ready_percent);
    if (inject && !result_presenting && !results.empty() && chance(result_percent)) result_presenting = true;
    dut->i_inject_result_valid = result_presenting;
    if (result_presenting) {
      const InjectedResult& res = results.front();
      dut->i_inject_channel = res.channel;
      dut->i_inject_half = res.half;
      dut->i_inject_final = res.final_codeword;
      dut->i_inject_failed = res.failed;
      dut->i_inject_errata = res.errata;
      dut->i_inject_conflict = res.conflict;
      dut->i_inject_count = res.count;
      uint64_t position = 0, value = 0;
      for (int i = kErasureMax - 1; i >= 0; i--) {
        position = (position << 8) | static_cast<uint64_t>(res.position[i]);
        value = (value << 8) | static_cast<uint64_t>(res.value[i]);
      }
      dut->i_inject_position = position;
      dut->i_inject_value = value;
    }
  }

  // Job fields against the reference of the codeword it belongs to
  void check_job() {
    int ch = dut->o_job_channel;
    ChannelCheck& c = sb.channel[ch];
    if (c.jobs.empty()) {
      error("channel %d: job that no codeword expects", ch);
      return;
    }
    Frame* fr = c.jobs.front().first;
    size_t codeword = c.jobs.front().second;
    c.jobs.pop_front();
    JobFields want = expected_job(*fr, codeword, fr->settings);
    cover.jobs_checked++;
    if (want.count) cover.jobs_with_candidates++;
    uint64_t positions = dut->o_job_erasure_position;
    bool same = static_cast<int>(dut->o_job_length) == want.length &&
                static_cast<bool>(dut->o_job_erasure_enable) == want.enable &&
                static_cast<int>(dut->o_job_erasure_count) == want.count &&
                static_cast<int>(dut->o_job_final) == static_cast<int>(codeword + 1 == fr->beats.size());
    for (int i = 0; i < kErasureMax; i++) same = same && static_cast<int>((positions >> (8 * i)) & 0xFF) == want.position[i];
    if (!same) {
      error("channel %d: job of codeword %d of frame %d, erasure count %d", ch, static_cast<int>(codeword), fr->id,
            static_cast<int>(dut->o_job_erasure_count));
      error("  expected count %d, first positions %d %d %d", want.count, want.position[0], want.position[1],
            want.position[2]);
    }
    if (inject) {
      InjectedResult res = make_result(*fr, codeword);
      res.channel = ch;
      res.half = dut->o_job_half;
      res.final_codeword = dut->o_job_final;
      results.push_back(res);
    }
  }

  void drive() {
    change_settings();
    dut->i_erasure_enable = cfg.enable;
    dut->i_erasure_threshold = cfg.threshold;
    dut->i_erasure_max = cfg.max;
    drive_decoder();
    if (!presenting && chance(token_percent)) {
      int start = rand_int(0, kChannels - 1);
      for (int i = 0; i < kChannels; i++) {
        int ch = (start + i) % kChannels;
        if (channel_can_send(ch)) {
          presenting = true;
          present_channel = ch;
          break;
        }
      }
    }
    dut->i_frame_valid = presenting;
    if (presenting) {
      Frame* fr = pending[present_channel].front();
      const Token& t = fr->tokens[token_index[present_channel]];
      dut->i_frame_kind = t.kind;
      dut->i_frame_channel = present_channel;
      dut->i_frame_bit_count = t.bit_count;
      dut->i_frame_bits = t.bits;
      dut->i_frame_reliability = t.reliability;
      dut->i_frame_last = t.last;
      dut->i_header_time = fr->time;
      dut->i_header_length = fr->length;
      dut->i_header_type = fr->type;
      dut->i_header_sequence = fr->sequence;
      dut->i_header_timing = fr->timing;
      dut->i_header_frequency = fr->frequency;
      dut->i_header_power = fr->power;
      dut->i_header_power_b = fr->power_b;
      dut->i_header_weights = fr->weights;
      dut->i_header_reference = fr->reference;
    }
    dut->i_record_ready = chance(ready_percent);
  }

  void accept_token() {
    int ch = present_channel;
    Frame* fr = pending[ch].front();
    if (token_index[ch] == 0) {
      sb.channel[ch].sent.push_back(fr);
      fr->settings = cfg;
      change_after_open = chance(30);
      size_t complete = fr->tb_aborted ? static_cast<size_t>(fr->complete_at_abort) : fr->beats.size();
      for (size_t i = 0; i < complete; i++) sb.channel[ch].jobs.push_back({fr, i});
    }
    if (last_accept_channel == ch && last_accept_cycle + 1 == cycle) cover.back_to_back++;
    last_accept_channel = ch;
    last_accept_cycle = cycle;
    token_index[ch]++;
    last_token_cycle[ch] = cycle;
    if (token_index[ch] == fr->tokens.size()) {
      pending[ch].pop_front();
      token_index[ch] = 0;
    }
    presenting = false;
  }

  Record read_record() {
    Record r{};
    r.kind = dut->o_record_kind;
    r.channel = dut->o_record_channel;
    r.offset = dut->o_record_offset;
    r.first = dut->o_record_first;
    r.last = dut->o_record_last;
    r.final_codeword = dut->o_record_final;
    r.strobe = dut->o_record_strobe;
    for (int i = 0; i < 16; i++) r.data[i] = static_cast<uint8_t>(dut->o_record_data[i / 4] >> (8 * (i % 4)));
    r.status = dut->o_record_status;
    r.corrected = dut->o_record_corrected;
    r.failed = dut->o_record_failed;
    r.errata = dut->o_record_errata;
    r.conflict = dut->o_record_conflict;
    r.time = dut->o_record_time;
    r.length = dut->o_record_length;
    r.type = dut->o_record_type;
    r.sequence = dut->o_record_sequence;
    r.timing = dut->o_record_timing;
    r.frequency = dut->o_record_frequency;
    r.power = dut->o_record_power;
    r.power_b = dut->o_record_power_b;
    r.weights = dut->o_record_weights;
    r.reference = dut->o_record_reference;
    return r;
  }

  void step() {
    drive();
    dut->eval();
    if (dut->o_overrun) sb.channel[dut->o_overrun_channel].overrun_events++;
    if (dut->o_failed) sb.channel[dut->o_failed_channel].failed_events++;
    if (dut->o_errata) sb.channel[dut->o_errata_channel].errata_events++;
    if (dut->o_conflict) sb.channel[dut->o_conflict_channel].conflict_events++;
    if (dut->o_job_fire) {
      job_fires++;
      if (check_jobs) check_job();
    }
    if (result_presenting && dut->o_result_ready) {
      results.pop_front();
      result_presenting = false;
    }
    if (dut->o_record_valid && dut->i_record_ready) {
      Record r = read_record();
      if (r.kind == kRecordData && r.last && r.final_codeword) {
        last_beat_latency[r.channel] = static_cast<int64_t>(cycle - last_token_cycle[r.channel]);
      }
      check_record(sb, r);
    }
    if (presenting && dut->o_frame_ready) accept_token();
    dut->i_clk = 1;
    dut->eval();
    dut->i_clk = 0;
    dut->eval();
    cycle++;
    if (cycle > watchdog) {
      std::printf("FAIL: watchdog at cycle %llu\n", static_cast<unsigned long long>(cycle));
      std::exit(1);
    }
  }

  void reset(int cycles) {
    dut->i_rst_n = 0;
    dut->i_frame_valid = 0;
    dut->i_inject_result_valid = 0;
    dut->i_inject_job_ready = 0;
    for (int i = 0; i < cycles; i++) {
      dut->i_clk = 1;
      dut->eval();
      dut->i_clk = 0;
      dut->eval();
      cycle++;
    }
    dut->i_rst_n = 1;
    for (auto& p : pending) p.clear();
    for (auto& t : token_index) t = 0;
    presenting = false;
    results.clear();
    result_presenting = false;
    sb.reset();
  }

  Frame* add(Frame fr) {
    storage.push_back(std::move(fr));
    Frame* p = &storage.back();
    pending[p->channel].push_back(p);
    return p;
  }

  bool idle() {
    for (int ch = 0; ch < kChannels; ch++) {
      if (!pending[ch].empty() || sb.channel[ch].current) return false;
    }
    return !presenting && results.empty();
  }

  // Run until every frame has been sent and every record closed
  void run_to_idle(uint64_t limit) {
    uint64_t start = cycle;
    while (!idle()) {
      step();
      if (cycle - start > limit) {
        error("traffic did not drain within %d cycles", static_cast<int>(limit));
        return;
      }
    }
    for (int i = 0; i < 400; i++) step();
  }

  // Overrun events against overrun closes and refused frames, per channel
  void check_accounting(const char* phase) {
    for (int ch = 0; ch < kChannels; ch++) {
      ChannelCheck& c = sb.channel[ch];
      int refused = c.refused + static_cast<int>(c.sent.size());
      if (c.overrun_events != refused + c.overrun_closes) {
        std::printf("  (%s)\n", phase);
        error("channel %d: %d overrun events, %d refused frames, %d overrun closes", ch, c.overrun_events, refused,
              c.overrun_closes);
      }
      if (c.failed_events != c.failed_drained) {
        std::printf("  (%s)\n", phase);
        error("channel %d: %d failed-codeword events, %d failed codewords drained", ch, c.failed_events,
              c.failed_drained);
      }
      if (c.errata_events != c.errata_drained || c.conflict_events != c.conflict_drained) {
        std::printf("  (%s)\n", phase);
        error("channel %d: %d errata and %d conflict events, %d and %d drained", ch, c.errata_events,
              c.conflict_events, c.errata_drained, c.conflict_drained);
      }
      if (check_jobs && !c.jobs.empty() && pending[ch].empty() && !c.current) {
        std::printf("  (%s)\n", phase);
        error("channel %d: %d expected jobs never came", ch, static_cast<int>(c.jobs.size()));
      }
    }
  }
};

int random_length() {
  static const int lengths[] = {1, 249, 250, 498, 2000};
  return chance(50) ? lengths[rand_int(0, 4)] : rand_int(1, 2000);
}

}  // namespace

int main(int argc, char** argv) {
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) rng.seed(std::stoull(arg.substr(6)));
  }
  Bench b(argc, argv);
  auto& dut = b.dut;

  // Worked example of the frame format: seed 0x4235, codeword a5 86 a5 c2 19 bd e0
  {
    std::vector<uint8_t> word = gf256::encode({0xA5});
    const uint8_t expect_word[7] = {0xa5, 0x86, 0xa5, 0xc2, 0x19, 0xbd, 0xe0};
    const uint8_t expect_scrambled[7] = {0x29, 0x3b, 0x8e, 0x4c, 0xe0, 0x9b, 0xf6};
    Scrambler s(0x4235);
    for (int i = 0; i < 7; i++) {
      uint8_t out = 0;
      for (int bit = 7; bit >= 0; bit--) out = static_cast<uint8_t>((out << 1) | (((word[i] >> bit) & 1) ^ s.next()));
      if (word[i] != expect_word[i] || out != expect_scrambled[i]) error("worked example differs at byte %d", i);
    }
  }

  dut->i_clk = 0;
  dut->i_record_ready = 1;
  b.reset(4);
  int totals_ok = 0, totals_aborted = 0, totals_overrun = 0, totals_refused = 0, totals_failed = 0;
  auto collect = [&]() {
    for (auto& c : b.sb.channel) {
      totals_ok += c.closes_ok;
      totals_aborted += c.closes_aborted;
      totals_overrun += c.overrun_closes;
      totals_refused += c.refused + static_cast<int>(c.sent.size());
      totals_failed += c.failed_drained;
    }
  };

  // Phase 1: single frames of the boundary lengths, input in the first cycle after reset
  std::printf("phase 1: boundary lengths on one channel\n");
  for (int length : {1, 249, 250, 498, 2000}) {
    b.add(make_frame(3, length, 0, 0));
    b.add(make_frame(3, length, 60, 10));
  }
  b.token_percent = 100;
  b.ready_percent = 100;
  b.run_to_idle(200000);
  b.check_accounting("phase 1");

  // Phase 2: latency, decoder idle, final codeword k = 249 with 17 beats
  std::printf("phase 2: latency\n");
  int64_t latency_errors = 0, latency_clean = 0, latency_behind = 0;
  {
    b.add(make_frame(5, 498, 100, 0));
    b.run_to_idle(100000);
    latency_errors = b.last_beat_latency[5];
    b.add(make_frame(5, 498, 0, 0));
    b.run_to_idle(100000);
    latency_clean = b.last_beat_latency[5];
    // Two frames end one cycle apart: channel 7 first, channel 8 in the next cycle
    Frame* first = b.add(make_frame(7, 498, 100, 0));
    Frame* second = b.add(make_frame(8, 498, 100, 0));
    Token last_first = first->tokens.back();
    Token last_second = second->tokens.back();
    first->tokens.pop_back();
    second->tokens.pop_back();
    while (!b.pending[7].empty() || !b.pending[8].empty() || b.presenting) b.step();
    for (int i = 0; i < 2000; i++) b.step();
    first->tokens.push_back(last_first);
    b.pending[7].push_back(first);
    b.token_index[7] = first->tokens.size() - 1;
    second->tokens.push_back(last_second);
    b.pending[8].push_back(second);
    b.token_index[8] = second->tokens.size() - 1;
    b.presenting = true;
    b.present_channel = 7;
    b.step();
    b.presenting = true;
    b.present_channel = 8;
    b.step();
    b.run_to_idle(100000);
    latency_behind = b.last_beat_latency[8];
  }
  std::printf("latency last token to last beat: decoder idle with errors %lld, clean %lld, one job ahead %lld\n",
              static_cast<long long>(latency_errors), static_cast<long long>(latency_clean),
              static_cast<long long>(latency_behind));
  if (latency_errors != 116 || latency_clean != 34 || latency_behind != 186) {
    error("latency differs from the documented 116, 34 and 186 cycles");
  }
  b.check_accounting("phase 2");

  // Phase 3: sixteen channels interleaved, errors, aborts, DMA backpressure
  std::printf("phase 3: interleaved channels\n");
  collect();
  b.reset(3);
  for (int round = 0; round < 4; round++) {
    for (int ch = 0; ch < kChannels; ch++) {
      Frame* fr = b.add(make_frame(ch, random_length(), 40, 8));
      if (chance(12)) abort_frame_at(*fr, rand_int(1, static_cast<int>(fr->tokens.size()) - 1));
    }
  }
  b.token_percent = 60;
  b.ready_percent = 60;
  b.run_to_idle(3000000);
  b.check_accounting("phase 3");

  // Phase 3b: aborts just after a codeword completes, so its queued job is dropped
  std::printf("phase 3b: aborts behind queued codewords\n");
  for (int ch = 0; ch < kChannels; ch += 2) {
    Frame* fr = b.add(make_frame(ch, 498 + rand_int(0, 1000), 40, 0));
    abort_frame_at(*fr, token_after_first_codeword(*fr));
  }
  b.token_percent = 100;
  b.ready_percent = 100;
  b.run_to_idle(1000000);
  b.check_accounting("phase 3b");
  if (dropped_after_abort == 0) error("no queued codeword was dropped by an abort");

  // Phase 4: reset in mid traffic, then traffic again from the first cycle
  std::printf("phase 4: reset in mid traffic\n");
  for (int ch = 0; ch < kChannels; ch++) b.add(make_frame(ch, random_length(), 30, 5));
  b.token_percent = 90;
  b.ready_percent = 50;
  for (int i = 0; i < 30000; i++) b.step();
  collect();
  b.reset(2);
  for (int ch = 0; ch < kChannels; ch += 3) b.add(make_frame(ch, random_length(), 30, 5));
  b.run_to_idle(1000000);
  b.check_accounting("phase 4");
  collect();

  // Phase 5: a long DMA stall with frames following closely, overruns expected
  std::printf("phase 5: long DMA stall\n");
  b.reset(2);
  b.sb.allow_overrun = true;
  b.gate_open = false;
  b.check_jobs = false;
  for (int round = 0; round < 3; round++) {
    for (int ch = 0; ch < kChannels; ch++) b.add(make_frame(ch, rand_int(250, 2000), 20, 5));
  }
  b.token_percent = 100;
  b.ready_percent = 0;
  for (int i = 0; i < 60000; i++) b.step();
  b.ready_percent = 70;
  b.run_to_idle(3000000);
  b.check_accounting("phase 5");
  collect();

  // Erasure candidates. From here the testbench returns the decoder's
  // results itself, so that errata corrections and conflicts can be made up.
  b.reset(2);
  b.sb.allow_overrun = false;
  b.gate_open = true;
  b.check_jobs = true;
  b.inject = true;

  // Phase 6: the worked example, F = 3 and T = 8, bytes 4, 9, 17 and 30 of
  // reliability 6, 2, 6 and 2 give the list (9, 2), (30, 2), (4, 6)
  std::printf("phase 6: worked example of the candidate list\n");
  {
    Frame fr = make_frame(2, 40, 0, 0, 0);
    const int bytes[4] = {4, 9, 17, 30};
    const int weak[4] = {6, 2, 6, 2};
    for (int i = 0; i < 4; i++) fr.bit_reliability[8 * bytes[i] + 3] = weak[i];
    retoken(fr);
    Settings example;
    example.enable = true;
    example.threshold = 8;
    example.max = 3;
    JobFields want = expected_job(fr, 0, example);
    if (want.count != 3 || want.position[0] != 9 || want.position[1] != 30 || want.position[2] != 4) {
      error("reference list of the worked example differs");
    }
    b.cfg = example;
    b.add(std::move(fr));
    b.token_percent = 100;
    b.ready_percent = 100;
    b.run_to_idle(100000);
    b.check_accounting("phase 6");

    // A frame cut short inside a byte of unreliable bits, then a clean frame
    // on the same channel: its first byte must not inherit the cut byte's
    // minimum, so its job carries no candidate
    Frame cut = make_frame(2, 40, 0, 0, 0);
    for (int& r : cut.bit_reliability) r = 0;
    retoken(cut);
    size_t keep = 0;
    int bits = 0;
    for (size_t i = 1; i < cut.tokens.size(); i++) {
      bits += cut.tokens[i].bit_count;
      if (i >= 10 && bits % 8 != 0) {
        keep = i + 1;
        break;
      }
    }
    truncate_frame_at(cut, keep);
    b.add(std::move(cut));
    b.add(make_frame(2, 40, 0, 0, 0));
    b.run_to_idle(100000);
    b.check_accounting("phase 6");
  }

  // Phase 7: one channel back to back, settings changing under the frames
  std::printf("phase 7: one channel, tokens back to back\n");
  b.random_settings = true;
  b.cfg_change_percent = 1;
  for (int i = 0; i < 24; i++) {
    static const int weak_levels[] = {1, 4, 12, 30};
    Frame* fr = b.add(make_frame(9, random_length(), 0, 0, weak_levels[rand_int(0, 3)]));
    if (chance(15)) abort_frame_at(*fr, rand_int(1, static_cast<int>(fr->tokens.size()) - 1));
    else if (chance(20)) truncate_frame_at(*fr, rand_int(2, static_cast<int>(fr->tokens.size()) - 1));
  }
  b.token_percent = 100;
  b.ready_percent = 90;
  b.job_ready_percent = 80;
  b.result_percent = 80;
  b.run_to_idle(2000000);
  b.check_accounting("phase 7");

  // Phase 8: every channel interleaved, nothing may cross between them
  std::printf("phase 8: interleaved channels with erasure candidates\n");
  for (int round = 0; round < 3; round++) {
    for (int ch = 0; ch < kChannels; ch++) {
      Frame* fr = b.add(make_frame(ch, random_length(), 0, 0, rand_int(1, 20)));
      if (chance(12)) abort_frame_at(*fr, rand_int(1, static_cast<int>(fr->tokens.size()) - 1));
    }
  }
  b.cfg_change_percent = 2;
  b.token_percent = 70;
  b.ready_percent = 60;
  b.job_ready_percent = 50;
  b.result_percent = 50;
  b.run_to_idle(4000000);
  b.check_accounting("phase 8");
  collect();

  std::printf("erasure: jobs checked %d (%d with candidates), full lists %d, parity candidates %d, ties %d, "
              "threshold bytes %d, more candidates than F %d, weak bits spanning bytes %d, settings changed in a "
              "frame %d, back-to-back tokens %d\n",
              cover.jobs_checked, cover.jobs_with_candidates, cover.full, cover.parity, cover.ties, cover.boundary,
              cover.overflow, cover.spanning_weak, cover.changed_in_frame, cover.back_to_back);
  std::printf("results: errata %d, conflicts %d, five corrections %d, zero values %d, parity corrections %d\n",
              cover.errata_results, cover.conflict_results, cover.five_corrections, cover.zero_values,
              cover.parity_corrections);
  if (!cover.jobs_with_candidates || !cover.full || !cover.parity || !cover.ties || !cover.boundary ||
      !cover.overflow || !cover.spanning_weak || !cover.changed_in_frame || !cover.back_to_back ||
      !cover.errata_results || !cover.conflict_results || !cover.five_corrections || !cover.zero_values ||
      !cover.parity_corrections) {
    error("an erasure case was not exercised");
  }

  std::printf("records %d, data beats %d, jobs %d; closes ok %d, aborted %d, overrun %d; refused frames %d; "
              "failed codewords drained %d; aborts that dropped a queued codeword %d; cycles %llu\n",
              b.sb.records, b.sb.beats, b.job_fires, totals_ok, totals_aborted, totals_overrun, totals_refused,
              totals_failed, dropped_after_abort, static_cast<unsigned long long>(b.cycle));
  if (totals_overrun == 0 || totals_aborted == 0 || totals_failed == 0 || totals_ok < 60) {
    error("a case was not exercised: ok %d, aborted %d, overrun %d, failed %d", totals_ok, totals_aborted,
          totals_overrun, totals_failed);
  }
  std::printf("opens with the reference flag set %d, clear %d\n", b.sb.reference_opens[1], b.sb.reference_opens[0]);
  if (b.sb.reference_opens[0] == 0 || b.sb.reference_opens[1] == 0) {
    error("the reference flag was not seen both set and clear");
  }
  dut->final();
#if VM_COVERAGE
  b.context->coveragep()->write();
#endif
  if (errors_total) {
    std::printf("FAIL: %d errors\n", errors_total);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
