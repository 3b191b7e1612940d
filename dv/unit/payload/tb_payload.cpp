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

std::mt19937_64 rng(0x9a71'0ad5u);
int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int percent) { return rand_int(0, 99) < percent; }

int errors_total = 0;
void error(const char* fmt, int a = 0, int b = 0, int c = 0, int d = 0) {
  errors_total++;
  if (errors_total <= 30) {
    std::printf("ERROR: ");
    std::printf(fmt, a, b, c, d);
    std::printf("\n");
  }
}

struct Token {
  int kind = kKindBits;
  int bit_count = 0;
  int bits = 0;
  int last = 0;
};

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
  std::vector<std::vector<Beat>> beats;  // per codeword
  std::vector<int> corrections;          // per codeword, 0 when failed
  std::vector<bool> fails;
  std::vector<Token> tokens;             // OPEN, bits, maybe ABORT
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

Frame make_frame(int channel, int length, int error_percent, int fail_percent) {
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
    coded.insert(coded.end(), word.begin(), word.end());
  }

  // Scrambled bit stream, cut into tokens of 1 to 3 bits
  Scrambler scrambler(0x4000 | (fr.type << 8) | fr.sequence);
  std::vector<int> bits;
  for (uint8_t byte : coded) {
    for (int i = 7; i >= 0; i--) bits.push_back(((byte >> i) & 1) ^ scrambler.next());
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
    for (int i = 0; i < count; i++) t.bits = (t.bits << 1) | bits[at + i];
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

// Index of the first token after the first codeword
size_t token_after_first_codeword(const Frame& fr) {
  int bits = 0;
  for (size_t i = 1; i < fr.tokens.size(); i++) {
    bits += fr.tokens[i].bit_count;
    if (bits >= 8 * (kRsK + kParity)) return i + 1;
  }
  return fr.tokens.size() - 1;
}

int dropped_after_abort = 0;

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
  int closes_ok = 0;
  int closes_aborted = 0;
  bool closed_last = true;  // last matched record is closed
};

struct Scoreboard {
  ChannelCheck channel[kChannels];
  int burst_channel = -1;
  int records = 0;
  int beats = 0;
  bool allow_overrun = false;

  void reset() {
    for (auto& c : channel) {
      c = ChannelCheck();
    }
    burst_channel = -1;
  }
};

struct Record {
  int kind, channel, offset, first, last, final_codeword, strobe, status, corrected, failed;
  uint8_t data[16];
  uint64_t time;
  int length, type, sequence, timing, frequency, power, power_b, weights;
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
        r.weights != fr->weights) {
      error("channel %d: OPEN header differs for frame %d", r.channel, fr->id);
    }
    c.current = fr;
    c.codeword = 0;
    c.beat = 0;
    c.corrected = 0;
    c.failed_map = 0;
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
    if (c.beat == 0) {
      if (fr->fails[c.codeword]) {
        c.failed_map |= 1 << c.codeword;
        c.failed_drained++;
      } else {
        c.corrected += fr->corrections[c.codeword];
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

  void drive() {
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
    }
    dut->i_record_ready = chance(ready_percent);
  }

  void accept_token() {
    int ch = present_channel;
    Frame* fr = pending[ch].front();
    if (token_index[ch] == 0) sb.channel[ch].sent.push_back(fr);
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
    r.time = dut->o_record_time;
    r.length = dut->o_record_length;
    r.type = dut->o_record_type;
    r.sequence = dut->o_record_sequence;
    r.timing = dut->o_record_timing;
    r.frequency = dut->o_record_frequency;
    r.power = dut->o_record_power;
    r.power_b = dut->o_record_power_b;
    r.weights = dut->o_record_weights;
    return r;
  }

  void step() {
    drive();
    dut->eval();
    if (dut->o_overrun) sb.channel[dut->o_overrun_channel].overrun_events++;
    if (dut->o_failed) sb.channel[dut->o_failed_channel].failed_events++;
    if (dut->o_job_fire) job_fires++;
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
    return !presenting;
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

  std::printf("records %d, data beats %d, jobs %d; closes ok %d, aborted %d, overrun %d; refused frames %d; "
              "failed codewords drained %d; aborts that dropped a queued codeword %d; cycles %llu\n",
              b.sb.records, b.sb.beats, b.job_fires, totals_ok, totals_aborted, totals_overrun, totals_refused,
              totals_failed, dropped_after_abort, static_cast<unsigned long long>(b.cycle));
  if (totals_overrun == 0 || totals_aborted == 0 || totals_failed == 0 || totals_ok < 60) {
    error("a case was not exercised: ok %d, aborted %d, overrun %d, failed %d", totals_ok, totals_aborted,
          totals_overrun, totals_failed);
  }
  dut->final();
  if (errors_total) {
    std::printf("FAIL: %d errors\n", errors_total);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
