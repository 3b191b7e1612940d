// Command-line driver of the bit-true model
#include <cctype>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <array>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "lrx_model.h"

namespace {

const char* const USAGE =
    "usage: lrx_model <frontend|backend|chain|payload|frame-sync|canceller|burst-detect> [options]\n"
    "inputs:\n"
    "  --adc FILE             ADC words, text lines 'cycle i q [b_i b_q]', and 'enable MASK', 'ant-enable VALUE',\n"
    "                         'erasure-ctrl VALUE' or 'phase-inc CH VALUE'\n"
    "  --adc-bin FILE         ADC words, little-endian int16 I and Q pairs, word n at cycle floor(100*n/7)\n"
    "  --adc-b-bin FILE       antenna B words of --adc-bin in the same format (zero without it)\n"
    "  --cf FILE              channel-filter samples, text lines 'cycle channel period exponent i q\n"
    "                         [exponent_b i_b q_b]', and 'enable MASK', 'ant-enable VALUE', 'dma 0|1',\n"
    "                         'erasure-ctrl VALUE' or 'free CH INDEX'\n"
    "  --frame-tokens FILE    frame tokens for the payload unit, lines as written by --out-frame-tokens\n"
    "  --decisions FILE       decisions for the frame sync, lines as written by --out-decisions\n"
    "  --symbols FILE         symbol tokens for the canceller command, lines as written by --out-symbols; a\n"
    "                         token of cycle C is taken after every sample of --cf with a cycle up to C\n"
    "  --mf FILE              matched filter samples for the burst-detect command, lines as written by --out-mf,\n"
    "                         and 'frame MASK' and 'header-due MASK' (the frame sync's levels, zero by default),\n"
    "                         each applying from the next sample\n"
    "  The --cf input also takes 'phase-inc CH VALUE' (PHASE_INC and a retune of CH), 'cancel-ctrl LIST' and\n"
    "  'cancel-step FAST,SLOW', and in the canceller command 'acquiring MASK' and 'frame MASK' (the canceller's\n"
    "  acquiring and frame-active flags, zero by default), each applying from the next sample\n"
    "configuration (register values):\n"
    "  --enable MASK --ant-enable VALUE (ANT_ENABLE, A in bits 15:0 and B in 31:16, default 0xFFFF)\n"
    "  --cancel-ctrl LIST     CANCEL_CTRL as victim:source pairs (3:4,5:4), ENABLE clear on the others\n"
    "  --cancel-step FAST,SLOW  CANCEL_STEP (default 5,10)\n"
    "  --phase-inc CH=VALUE --ramp-delta V --squelch-open V --squelch-close V\n"
    "  --squelch-hang V --bridge-time V --noise-shift V --sync-threshold V --search-length V\n"
    "  --ring-log2 CH=L|all=L --no-auto-free --dma-disable\n"
    "  --erasure-ctrl VALUE   ERASURE_CTRL (ENABLE bit 0, THRESHOLD bits 7:4, MAX bits 10:8, default 0x420); a\n"
    "                         MAX of 0 is stored as 1 and one above 5 as 5, as the register does. An\n"
    "                         'erasure-ctrl VALUE' line of an input applies from the next word or sample and\n"
    "                         each channel takes it at its next FRAME_OPEN\n"
    "  --station-offset N     ring entry of a period = the boundary cycle of its first sample + N (default 41,\n"
    "                         the matched filter latency, with the cycle count as station time); from ADC words\n"
    "                         the boundary cycle is the front end's output cycle, 133 + 106 j after the word\n"
    "outputs (text, one item a line, in production order):\n"
    "  --out-cf --out-mf --out-detector --out-cancel --out-cancel-input --out-bursts --out-symbols --out-decisions --out-frame-tokens\n"
    "  --out-record-tokens --out-records --out-counters FILE\n"
    "  counters: name channel count, the names including errata_cw (CNT_ERRATA_CW) and conflict (CNT_CONFLICT)\n"
    "  record-tokens: CLOSE channel status corrected failed errata conflict\n"
    "  Antenna A takes the columns of a single-antenna line, and antenna B and the weights (mask shifted shift)\n"
    "  follow at the end of the line:\n"
    "  cf: cycle channel period exponent i q, then exponent_b i_b q_b; the front end's output, and in the\n"
    "      canceller command the canceller's output\n"
    "  cancel: one line per victim compute, cycle channel period exponent i q exponent_b i_b q_b cancelled_a\n"
    "          cancelled_b usable replayed slow rise cleared clear_cause saturated referenced, where cycle is\n"
    "          the arrival of the victim's sample and period and the lanes are those of the output it computed\n"
    "          for the next period, which leaves with the victim's next sample\n"
    "  mf: channel period exponent i q, then exponent_b i_b q_b\n"
    "  detector: channel p s floor accumulator above squelch armed calm, then p_b s_b floor_b accumulator_b\n"
    "            above_a above_b valid_a valid_b fire wait rise_at_open, one line per matched filter sample of an\n"
    "            enabled channel, the floors before the sample and the rest after it, above being either antenna's,\n"
    "            wait a ramp held back for a due header check and rise_at_open a ramp on an arming from outside\n"
    "            the frame on a sample that sees the frame open\n"
    "  bursts: channel period power sample, then mask shifted shift, the power being antenna A's short-term\n"
    "          power and the sample the channel's sample count since the start\n"
    "  cancel-input: the samples at the canceller's input in the --cf format, with an 'acquiring MASK' or 'frame\n"
    "                MASK' line ahead of a sample whose flags differ from the previous sample's (both start at 0)\n"
    "  symbols: channel burst_start period exponent i q timing power, then exponent_b i_b q_b power_b mask\n"
    "           shifted shift slip ready replay squelch cycle, cycle being that of the sample whose processing\n"
    "           produced the symbol\n"
    "  decisions: channel burst_start period bits diff_phase frequency timing power, then power_b mask shifted\n"
    "             shift margin margin_up (the --decisions input takes the same, the B fields default to antenna A\n"
    "             alone and the margin to 15 with margin_up 0)\n"
    "  frame-tokens: OPEN channel time length type sequence timing frequency power, then power_b mask shifted\n"
    "                shift (the --frame-tokens input likewise); BITS channel count bits last, then reliability[0]\n"
    "                reliability[1] reliability[2] (the input defaults to 15 on used bits and 0 on the others)\n";

[[noreturn]] void fail(const std::string& message) {
  std::fprintf(stderr, "lrx_model: %s\n%s", message.c_str(), USAGE);
  std::exit(2);
}

long long number(const std::string& text) {
  char* end = nullptr;
  const long long value = std::strtoll(text.c_str(), &end, 0);
  if (end == text.c_str() || *end) fail("not a number: " + text);
  return value;
}

std::pair<int, long long> channel_value(const std::string& text) {
  const auto equals = text.find('=');
  if (equals == std::string::npos) fail("expected CH=VALUE: " + text);
  const std::string channel = text.substr(0, equals);
  return {channel == "all" ? -1 : int(number(channel)), number(text.substr(equals + 1))};
}

// ANT_ENABLE register value: antenna A in bits 15:0, antenna B in bits 31:16
std::array<uint16_t, lrx::NUM_ANTENNAS> antenna_enable(long long value) {
  return {uint16_t(value & 0xFFFF), uint16_t((value >> 16) & 0xFFFF)};
}

// CANCEL_CTRL of every channel from victim:source pairs, "none" for no victim
void cancel_ctrl(const std::string& text, lrx::CancelConfig& config) {
  config.enable = 0;
  config.source.fill(0);
  if (text == "none") return;
  std::istringstream list(text);
  std::string pair;
  while (std::getline(list, pair, ',')) {
    const auto colon = pair.find(':');
    if (colon == std::string::npos) fail("expected VICTIM:SOURCE: " + pair);
    const long long victim = number(pair.substr(0, colon));
    const long long source = number(pair.substr(colon + 1));
    if (victim < 0 || victim >= lrx::NUM_CHANNELS || source < 0 || source >= lrx::NUM_CHANNELS)
      fail("channel out of range: " + pair);
    config.enable |= uint16_t(1u << victim);
    config.source[victim] = int(source);
  }
}

// CANCEL_STEP from FAST,SLOW
void cancel_step(const std::string& text, lrx::CancelConfig& config) {
  const auto comma = text.find(',');
  if (comma == std::string::npos) fail("expected FAST,SLOW: " + text);
  config.step_fast = int(number(text.substr(0, comma)));
  config.step_slow = int(number(text.substr(comma + 1)));
  if (config.step_fast < 0 || config.step_fast > 31 || config.step_slow < 0 || config.step_slow > 31)
    fail("step out of range: " + text);
}

// Optional trailing fields of a line: antenna B's power and the weights
void read_antenna_b(std::istringstream& fields, std::array<int, lrx::NUM_ANTENNAS>& power, lrx::Weights& weights) {
  int power_b = 0;
  lrx::Weights read;
  if (!(fields >> power_b)) {
    fields.clear();
    return;
  }
  if (!(fields >> read.mask >> read.shifted >> read.shift)) fail("antenna B fields without the weights");
  power[lrx::ANTENNA_B] = power_b;
  weights = read;
}

struct Options {
  std::string command;
  std::string adc, adc_bin, adc_b_bin, cf, frame_tokens, decisions, symbols, mf;
  std::map<std::string, std::string> out;
  lrx::FrontendConfig frontend;
  lrx::BackendConfig backend;
  bool dma_disable = false;
  long long station_offset = 41;
};

Options parse(int argc, char** argv) {
  if (argc < 2) fail("no command");
  Options options;
  options.command = argv[1];
  options.frontend.enable = 0xFFFF;
  for (int k = 2; k < argc; k++) {
    const std::string flag = argv[k];
    auto value = [&]() -> std::string {
      if (k + 1 >= argc) fail("missing value of " + flag);
      return argv[++k];
    };
    if (flag == "--adc") {
      options.adc = value();
    } else if (flag == "--adc-bin") {
      options.adc_bin = value();
    } else if (flag == "--adc-b-bin") {
      options.adc_b_bin = value();
    } else if (flag == "--ant-enable") {
      const auto enable = antenna_enable(number(value()));
      options.frontend.antenna_enable = enable;
      options.backend.antenna_enable = enable;
    } else if (flag == "--cf") {
      options.cf = value();
    } else if (flag == "--decisions") {
      options.decisions = value();
    } else if (flag == "--symbols") {
      options.symbols = value();
    } else if (flag == "--mf") {
      options.mf = value();
    } else if (flag == "--cancel-ctrl") {
      cancel_ctrl(value(), options.backend.cancel);
    } else if (flag == "--cancel-step") {
      cancel_step(value(), options.backend.cancel);
    } else if (flag == "--frame-tokens") {
      options.frame_tokens = value();
    } else if (flag == "--enable") {
      options.frontend.enable = uint16_t(number(value()));
      options.backend.enable = options.frontend.enable;
    } else if (flag == "--phase-inc") {
      const auto [channel, increment] = channel_value(value());
      for (int c = 0; c < lrx::NUM_CHANNELS; c++)
        if (channel < 0 || channel == c) {
          options.frontend.phase_increment[c] = uint32_t(increment);
          options.backend.cancel.phase_increment[c] = uint32_t(increment);
        }
    } else if (flag == "--ramp-delta") {
      options.backend.burst.ramp_delta = int(number(value()));
    } else if (flag == "--squelch-open") {
      options.backend.burst.squelch_open = int(number(value()));
    } else if (flag == "--squelch-close") {
      options.backend.burst.squelch_close = int(number(value()));
    } else if (flag == "--squelch-hang") {
      options.backend.burst.squelch_hang = int(number(value()));
    } else if (flag == "--bridge-time") {
      options.backend.burst.bridge_time = int(number(value()));
    } else if (flag == "--noise-shift") {
      options.backend.burst.noise_shift = int(number(value()));
    } else if (flag == "--sync-threshold") {
      options.backend.sync_threshold = int(number(value()));
    } else if (flag == "--search-length") {
      options.backend.search_length = int(number(value()));
    } else if (flag == "--ring-log2") {
      const auto [channel, log2] = channel_value(value());
      for (int c = 0; c < lrx::NUM_CHANNELS; c++)
        if (channel < 0 || channel == c) options.backend.dma.ring_log2_slots[c] = int(log2);
    } else if (flag == "--no-auto-free") {
      options.backend.dma.auto_free = false;
    } else if (flag == "--dma-disable") {
      options.dma_disable = true;
    } else if (flag == "--erasure-ctrl") {
      options.backend.erasure = lrx::ErasureConfig::from_register(uint32_t(number(value())));
    } else if (flag == "--station-offset") {
      options.station_offset = number(value());
    } else if (flag.rfind("--out-", 0) == 0) {
      options.out[flag.substr(6)] = value();
    } else {
      fail("unknown option " + flag);
    }
  }
  return options;
}

class Writer {
 public:
  explicit Writer(const std::string& path) {
    if (path.empty()) return;
    file_ = std::fopen(path.c_str(), "w");
    if (!file_) fail("cannot write " + path);
  }
  ~Writer() {
    if (file_) std::fclose(file_);
  }
  FILE* get() const { return file_; }
  explicit operator bool() const { return file_ != nullptr; }

 private:
  FILE* file_ = nullptr;
};

// ADC words from either input, one at a time
class AdcSource {
 public:
  explicit AdcSource(const Options& options) {
    if (!options.adc.empty()) {
      text_.open(options.adc);
      if (!text_) fail("cannot read " + options.adc);
    } else if (!options.adc_bin.empty()) {
      binary_ = std::fopen(options.adc_bin.c_str(), "rb");
      if (!binary_) fail("cannot read " + options.adc_bin);
      if (!options.adc_b_bin.empty()) {
        binary_b_ = std::fopen(options.adc_b_bin.c_str(), "rb");
        if (!binary_b_) fail("cannot read " + options.adc_b_bin);
      }
    } else {
      fail("no ADC input");
    }
  }
  ~AdcSource() {
    if (binary_) std::fclose(binary_);
    if (binary_b_) std::fclose(binary_b_);
  }
  // Configuration lines between words ('enable MASK', 'ant-enable VALUE', 'phase-inc CH VALUE') apply from the
  // next word, and an antenna enable line sets antenna_changed
  bool next(lrx::AdcWord& word, lrx::FrontendConfig& config, bool& antenna_changed) {
    if (binary_) {
      int16_t pair[2];
      if (std::fread(pair, sizeof(int16_t), 2, binary_) != 2) return false;
      word.cycle = count_ * 100 / 7;
      word.i = pair[0];
      word.q = pair[1];
      word.b_i = word.b_q = 0;
      if (binary_b_ && std::fread(pair, sizeof(int16_t), 2, binary_b_) == 2) {
        word.b_i = pair[0];
        word.b_q = pair[1];
      }
      count_++;
      return true;
    }
    std::string line;
    while (std::getline(text_, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      if (line[0] == 'e' || line[0] == 'p' || line[0] == 'a') {
        std::string key, a, b;
        fields >> key >> a >> b;
        if (key == "enable") {
          config.enable = uint16_t(number(a));
        } else if (key == "erasure-ctrl") {
          erasure = lrx::ErasureConfig::from_register(uint32_t(number(a)));
          erasure_changed = true;
        } else if (key == "ant-enable") {
          config.antenna_enable = antenna_enable(number(a));
          antenna_changed = true;
        } else if (key == "phase-inc") {
          config.phase_increment[number(a) & 15] = uint32_t(number(b));
          retuned |= uint16_t(1u << (number(a) & 15));
        } else {
          fail("bad ADC line: " + line);
        }
        continue;
      }
      long long cycle, i, q, b_i = 0, b_q = 0;
      if (!(fields >> cycle >> i >> q)) fail("bad ADC line: " + line);
      if (fields >> b_i) {
        if (!(fields >> b_q)) fail("bad ADC line: " + line);
      }
      word.cycle = uint64_t(cycle);
      word.i = int32_t(i);
      word.q = int32_t(q);
      word.b_i = int32_t(b_i);
      word.b_q = int32_t(b_q);
      return true;
    }
    return false;
  }

 private:
  std::ifstream text_;
  FILE* binary_ = nullptr;
  FILE* binary_b_ = nullptr;
  uint64_t count_ = 0;

 public:
  // The latest 'erasure-ctrl' line, with erasure_changed set when one was read
  lrx::ErasureConfig erasure;
  bool erasure_changed = false;
  // Channels with a 'phase-inc' line since the caller last cleared it
  uint16_t retuned = 0;
};

void write_cancel(FILE* file, const lrx::CancelCompute& compute) {
  const lrx::CancelObservation& o = compute.observation;
  const auto& lane = compute.output;
  std::fprintf(file, "%" PRIu64 " %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", compute.cycle, o.channel,
               o.out_period, lane[0].exponent, lane[0].i, lane[0].q, lane[1].exponent, lane[1].i, lane[1].q,
               int(o.cancelled[0]), int(o.cancelled[1]), o.usable, o.replayed, int(o.slow), int(o.rise),
               int(o.cleared), o.clear_cause, int(o.saturated), int(o.referenced));
}

void write_detector(FILE* file, const lrx::BurstObservation& d) {
  constexpr int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  std::fprintf(file, "%d %d %d %d %u %d %d %d %d %d %d %d %u %d %d %d %d %d %d %d\n", d.channel, d.power[A],
               d.short_term[A], d.floor[A], unsigned(d.noise[A]), int(d.above_any), int(d.squelch), int(d.armed),
               d.calm, d.power[B], d.short_term[B], d.floor[B], unsigned(d.noise[B]), int(d.above[A]),
               int(d.above[B]), int(d.valid[A]), int(d.valid[B]), int(d.fire), int(d.wait), int(d.rise_at_open));
}

void write_sample(FILE* file, const lrx::CfSample& s) {
  std::fprintf(file, "%" PRIu64 " %d %d %d %d %d %d %d %d\n", s.cycle, s.channel, s.period,
               s.lane[lrx::ANTENNA_A].exponent, s.lane[lrx::ANTENNA_A].i, s.lane[lrx::ANTENNA_A].q,
               s.lane[lrx::ANTENNA_B].exponent, s.lane[lrx::ANTENNA_B].i, s.lane[lrx::ANTENNA_B].q);
}

// A sample line of --cf: cycle channel period exponent i q [exponent_b i_b q_b]
lrx::CfSample read_sample(const std::string& line) {
  std::istringstream fields(line);
  long long cycle;
  lrx::CfSample s;
  lrx::Lane& a = s.lane[lrx::ANTENNA_A];
  lrx::Lane& b = s.lane[lrx::ANTENNA_B];
  if (!(fields >> cycle >> s.channel >> s.period >> a.exponent >> a.i >> a.q)) fail("bad sample line: " + line);
  if (fields >> b.exponent) {
    if (!(fields >> b.i >> b.q)) fail("bad sample line: " + line);
  }
  s.cycle = uint64_t(cycle);
  return s;
}

// A symbol line as --out-symbols writes it, with the cycle it was produced in
lrx::Symbol read_symbol(const std::string& line, uint64_t& cycle) {
  std::istringstream fields(line);
  lrx::Symbol s;
  lrx::Lane& a = s.lane[lrx::ANTENNA_A];
  lrx::Lane& b = s.lane[lrx::ANTENNA_B];
  int start = 0, replay = 0, squelch = 0;
  unsigned long long produced = 0;
  if (!(fields >> s.channel >> start >> s.period >> a.exponent >> a.i >> a.q >> s.timing >> s.power[lrx::ANTENNA_A] >>
        b.exponent >> b.i >> b.q >> s.power[lrx::ANTENNA_B] >> s.weights.mask >> s.weights.shifted >>
        s.weights.shift >> s.slip >> s.ready >> replay >> squelch >> produced))
    fail("bad symbol line: " + line);
  s.burst_start = start != 0;
  s.replay = replay != 0;
  s.squelch = squelch != 0;
  cycle = produced;
  return s;
}

void write_records(const Options& options, lrx::Backend& backend) {
  Writer records(options.out.count("records") ? options.out.at("records") : "");
  if (records) {
    for (const lrx::Record& record : backend.records) {
      std::fprintf(records.get(), "%d %d %zu ", record.channel, record.ring_index, record.bytes.size());
      for (uint8_t byte : record.bytes) std::fprintf(records.get(), "%02x", byte);
      std::fprintf(records.get(), "\n");
    }
  }
  Writer counters(options.out.count("counters") ? options.out.at("counters") : "");
  if (counters) {
    const lrx::Counters& c = backend.counters;
    const std::pair<const char*, const std::array<uint64_t, lrx::NUM_CHANNELS>*> table[] = {
        {"bursts", &c.bursts},       {"locks", &c.locks},       {"records", &c.records},
        {"crc_fail", &c.crc_fail},   {"cand_overflow", &c.cand_overflow},
        {"ring_full", &c.ring_full}, {"overrun", &c.overrun},   {"aborted", &c.aborted},
        {"failed_cw", &c.failed_cw}, {"errata_cw", &c.errata_cw}, {"conflict", &c.conflict},
        {"bus_error", &c.bus_error}};
    for (const auto& [name, values] : table)
      for (int ch = 0; ch < lrx::NUM_CHANNELS; ch++)
        std::fprintf(counters.get(), "%s %d %" PRIu64 "\n", name, ch, (*values)[ch]);
    std::fprintf(counters.get(), "input_overrun - %" PRIu64 "\n", c.input_overrun);
  }

  auto trace_file = [&](const char* key) { return Writer(options.out.count(key) ? options.out.at(key) : ""); };
  const lrx::Trace& trace = backend.trace;
  constexpr int A = lrx::ANTENNA_A, B = lrx::ANTENNA_B;
  if (Writer f = trace_file("mf"))
    for (const auto& s : trace.mf)
      std::fprintf(f.get(), "%d %d %d %d %d %d %d %d\n", s.channel, s.period, s.lane[A].exponent, s.lane[A].i, s.lane[A].q,
                   s.lane[B].exponent, s.lane[B].i, s.lane[B].q);
  if (Writer f = trace_file("detector"))
    for (const auto& d : trace.detector) write_detector(f.get(), d);
  if (Writer f = trace_file("bursts"))
    for (size_t k = 0; k < trace.bursts.size(); k++) {
      const lrx::BurstStart& b = trace.bursts[k];
      std::fprintf(f.get(), "%d %d %d %" PRIu64 " %d %d %d\n", b.channel, b.period, trace.burst_powers[k],
                   trace.burst_samples[k], b.weights.mask, b.weights.shifted, b.weights.shift);
    }
  if (Writer f = trace_file("symbols"))
    for (size_t k = 0; k < trace.symbols.size(); k++) {
      const lrx::Symbol& s = trace.symbols[k];
      std::fprintf(f.get(), "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %" PRIu64 "\n", s.channel,
                   int(s.burst_start), s.period, s.lane[A].exponent, s.lane[A].i, s.lane[A].q, s.timing, s.power[A],
                   s.lane[B].exponent, s.lane[B].i, s.lane[B].q, s.power[B], s.weights.mask, s.weights.shifted,
                   s.weights.shift, s.slip, s.ready, int(s.replay), int(s.squelch), trace.symbol_cycles[k]);
    }
  if (Writer f = trace_file("cancel"))
    for (const auto& compute : trace.cancel) write_cancel(f.get(), compute);
  if (Writer f = trace_file("cancel-input")) {
    uint16_t acquiring = 0, frame = 0;
    for (const auto& input : trace.cancel_input) {
      if (input.acquiring != acquiring) std::fprintf(f.get(), "acquiring 0x%04x\n", input.acquiring);
      if (input.frame_active != frame) std::fprintf(f.get(), "frame 0x%04x\n", input.frame_active);
      acquiring = input.acquiring;
      frame = input.frame_active;
      write_sample(f.get(), input.sample);
    }
  }
  if (Writer f = trace_file("decisions"))
    for (const auto& d : trace.decisions)
      std::fprintf(f.get(), "%d %d %d %d %d %d %d %d %d %d %d %d %d %d\n", d.channel, int(d.burst_start), d.period,
                   d.bits, d.diff_phase, d.frequency, d.timing, d.power[A], d.power[B], d.weights.mask,
                   d.weights.shifted, d.weights.shift, d.margin, int(d.margin_up));
  if (Writer f = trace_file("frame-tokens")) {
    for (const auto& t : trace.frame_tokens) {
      if (t.kind == lrx::FrameKind::Open)
        std::fprintf(f.get(), "OPEN %d %" PRIu64 " %d %d %d %d %d %d %d %d %d %d\n", t.channel, t.header.time_stamp,
                     t.header.length, t.header.frame_type, t.header.frame_sequence, t.header.timing, t.header.frequency,
                     t.header.power[A], t.header.power[B], t.header.weights.mask, t.header.weights.shifted,
                     t.header.weights.shift);
      else if (t.kind == lrx::FrameKind::Bits)
        std::fprintf(f.get(), "BITS %d %d %d %d %d %d %d\n", t.channel, t.bit_count, t.bits, int(t.last),
                     t.reliability[0], t.reliability[1], t.reliability[2]);
      else
        std::fprintf(f.get(), "ABORT %d\n", t.channel);
    }
  }
  if (Writer f = trace_file("record-tokens")) {
    for (const auto& t : trace.record_tokens) {
      if (t.kind == lrx::RecordKind::Open) {
        std::fprintf(f.get(), "OPEN %d\n", t.channel);
      } else if (t.kind == lrx::RecordKind::Close) {
        std::fprintf(f.get(), "CLOSE %d %d %d %d %d %d\n", t.channel, t.status, t.corrected_bytes, t.failed_codewords,
                     int(t.errata_corrected), int(t.conflict));
      } else {
        std::fprintf(f.get(), "DATA %d %d %d %d %d %04x ", t.channel, t.offset, int(t.burst_first), int(t.burst_last),
                     int(t.final_codeword), t.strobe);
        for (int lane = 15; lane >= 0; lane--) std::fprintf(f.get(), "%02x", t.data[lane]);
        std::fprintf(f.get(), "\n");
      }
    }
  }
}

// The canceller's lines of a --cf input; false for any other key
bool cancel_line(const std::string& key, const std::string& a, const std::string& b, lrx::CancelConfig& config) {
  if (key == "phase-inc") {
    config.phase_increment[number(a) & 15] = uint32_t(number(b));
  } else if (key == "cancel-ctrl") {
    cancel_ctrl(a, config);
  } else if (key == "cancel-step") {
    cancel_step(a, config);
  } else {
    return false;
  }
  return true;
}

// The canceller alone, fed with boundary samples and symbol tokens
int run_canceller(const Options& options) {
  lrx::Canceller canceller;
  canceller.config = options.backend.cancel;
  canceller.set_enable(options.backend.enable);
  Writer cf_out(options.out.count("cf") ? options.out.at("cf") : "");
  Writer cancel_out(options.out.count("cancel") ? options.out.at("cancel") : "");

  std::vector<std::pair<uint64_t, lrx::Symbol>> symbols;
  if (!options.symbols.empty()) {
    std::ifstream input(options.symbols);
    if (!input) fail("cannot read " + options.symbols);
    std::string line;
    while (std::getline(input, line)) {
      if (line.empty() || line[0] == '#') continue;
      uint64_t cycle = 0;
      const lrx::Symbol symbol = read_symbol(line, cycle);
      symbols.emplace_back(cycle, symbol);
    }
  }
  size_t next_symbol = 0;

  std::ifstream input(options.cf);
  if (!input) fail("cannot read " + options.cf);
  uint16_t acquiring = 0, frame = 0;
  std::string line;
  while (std::getline(input, line)) {
    if (line.empty() || line[0] == '#') continue;
    if (std::isalpha(static_cast<unsigned char>(line[0]))) {
      std::istringstream fields(line);
      std::string key, a, b;
      fields >> key >> a >> b;
      if (cancel_line(key, a, b, canceller.config)) {
        if (key == "phase-inc") canceller.retune(int(number(a)) & 15);
      } else if (key == "enable") {
        canceller.set_enable(uint16_t(number(a)));
      } else if (key == "acquiring") {
        acquiring = uint16_t(number(a));
      } else if (key == "frame") {
        frame = uint16_t(number(a));
      } else {
        fail("bad sample line: " + line);
      }
      continue;
    }
    const lrx::CfSample sample = read_sample(line);
    while (next_symbol < symbols.size() && symbols[next_symbol].first < sample.cycle)
      canceller.push_symbol(symbols[next_symbol++].second);
    const lrx::CfSample out = canceller.push(sample, acquiring, frame);
    if (cf_out) write_sample(cf_out.get(), out);
    if (cancel_out && canceller.last.computed)
      write_cancel(cancel_out.get(), {sample.cycle, canceller.last, canceller.stored_output(sample.channel)});
  }
  return 0;
}

// The burst detector alone, fed with matched filter samples and the frame sync's levels
int run_burst_detect(const Options& options) {
  lrx::BurstDetect detector;
  detector.config = options.backend.burst;
  std::array<uint16_t, lrx::NUM_ANTENNAS> effective{};
  for (int a = 0; a < lrx::NUM_ANTENNAS; a++)
    effective[a] = uint16_t(options.backend.enable & options.backend.antenna_enable[a]);
  detector.set_antenna_enable(effective);
  Writer detector_out(options.out.count("detector") ? options.out.at("detector") : "");

  std::ifstream input(options.mf);
  if (!input) fail("cannot read " + options.mf);
  uint16_t frame = 0, header_due = 0;
  std::string line;
  while (std::getline(input, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    if (std::isalpha(static_cast<unsigned char>(line[0]))) {
      std::string key, a;
      fields >> key >> a;
      if (key == "frame") {
        frame = uint16_t(number(a));
      } else if (key == "header-due") {
        header_due = uint16_t(number(a));
      } else {
        fail("bad matched filter line: " + line);
      }
      continue;
    }
    lrx::MfSample s;
    lrx::Lane& lane_a = s.lane[lrx::ANTENNA_A];
    lrx::Lane& lane_b = s.lane[lrx::ANTENNA_B];
    if (!(fields >> s.channel >> s.period >> lane_a.exponent >> lane_a.i >> lane_a.q))
      fail("bad matched filter line: " + line);
    if (fields >> lane_b.exponent) {
      if (!(fields >> lane_b.i >> lane_b.q)) fail("bad matched filter line: " + line);
    }
    if (s.channel < 0 || s.channel >= lrx::NUM_CHANNELS) fail("channel out of range: " + line);
    if (!((options.backend.enable >> s.channel) & 1)) continue;
    lrx::BurstStart start;
    detector.push(s, (frame >> s.channel) & 1, (header_due >> s.channel) & 1, start);
    if (detector_out) write_detector(detector_out.get(), detector.last);
  }
  return 0;
}

void keep_trace(const Options& options, lrx::Backend& backend) {
  for (const char* key : {"mf", "detector", "bursts", "symbols", "decisions", "frame-tokens", "record-tokens", "cancel",
                          "cancel-input"})
    if (options.out.count(key)) backend.trace.keep = true;
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse(argc, argv);
  const bool run_frontend = options.command == "frontend" || options.command == "chain";
  const bool run_backend = options.command == "backend" || options.command == "chain";
  const bool run_payload = options.command == "payload";
  const bool run_frame_sync = options.command == "frame-sync";
  if (options.command == "canceller") return run_canceller(options);
  if (options.command == "burst-detect") return run_burst_detect(options);
  if (!run_frontend && !run_backend && !run_payload && !run_frame_sync) fail("unknown command " + options.command);

  lrx::BackendConfig backend_config = options.backend;
  backend_config.station_time_base = uint64_t(options.station_offset - lrx::MF_LATENCY);
  lrx::Backend backend(backend_config);
  keep_trace(options, backend);
  if (options.dma_disable) backend.set_dma_enable(false);
  Writer cf_out(options.out.count("cf") ? options.out.at("cf") : "");

  if (run_frame_sync) {
    std::ifstream input(options.decisions);
    if (!input) fail("cannot read " + options.decisions);
    backend.trace.keep = true;
    std::string line;
    while (std::getline(input, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      lrx::Decision d;
      int start = 0;
      if (!(fields >> d.channel >> start >> d.period >> d.bits >> d.diff_phase >> d.frequency >> d.timing >>
            d.power[lrx::ANTENNA_A]))
        fail("bad decision line: " + line);
      d.margin = lrx::REL_MAX;
      read_antenna_b(fields, d.power, d.weights);
      int up = 0;
      if (fields >> d.margin) {
        if (!(fields >> up)) fail("margin without margin_up: " + line);
      }
      d.margin_up = up != 0;
      d.burst_start = start != 0;
      std::vector<lrx::FrameToken> tokens;
      lrx::FrameSyncEvents events;
      backend.frame_sync.push(d, tokens, events);
      backend.trace.frame_tokens.insert(backend.trace.frame_tokens.end(), tokens.begin(), tokens.end());
    }
    write_records(options, backend);
    return 0;
  }

  if (run_payload) {
    std::ifstream input(options.frame_tokens);
    if (!input) fail("cannot read " + options.frame_tokens);
    std::string line;
    while (std::getline(input, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      std::string kind;
      lrx::FrameToken token;
      fields >> kind >> token.channel;
      if (kind == "OPEN") {
        token.kind = lrx::FrameKind::Open;
        fields >> token.header.time_stamp >> token.header.length >> token.header.frame_type >>
            token.header.frame_sequence >> token.header.timing >> token.header.frequency >>
            token.header.power[lrx::ANTENNA_A];
        if (fields) read_antenna_b(fields, token.header.power, token.header.weights);
      } else if (kind == "BITS") {
        int last = 0;
        token.kind = lrx::FrameKind::Bits;
        fields >> token.bit_count >> token.bits >> last;
        token.last = last != 0;
        for (int k = 0; k < 3; k++) token.reliability[k] = k < token.bit_count ? lrx::REL_MAX : 0;
        if (fields) {
          std::array<int, 3> reliability{};
          if (fields >> reliability[0]) {
            if (!(fields >> reliability[1] >> reliability[2])) fail("bad token line: " + line);
            token.reliability = reliability;
          } else {
            fields.clear();
          }
        }
      } else if (kind == "ABORT") {
        token.kind = lrx::FrameKind::Abort;
      } else {
        fail("bad token line: " + line);
      }
      if (!fields) fail("bad token line: " + line);
      backend.push_frame_token(token);
    }
    write_records(options, backend);
    return 0;
  }

  if (run_frontend) {
    lrx::Frontend frontend;
    frontend.reset();
    frontend.config = options.frontend;
    AdcSource source(options);
    lrx::AdcWord word;
    std::vector<lrx::CfSample> samples;
    bool antenna_changed = false;
    while (source.next(word, frontend.config, antenna_changed)) {
      // the back end takes a new antenna enable with the front end, ahead of the samples still in flight
      if (antenna_changed) backend.set_antenna_enable(frontend.config.antenna_enable);
      if (source.erasure_changed) backend.set_erasure(source.erasure);
      source.erasure_changed = false;
      for (int c = 0; c < lrx::NUM_CHANNELS; c++) {
        if (!((source.retuned >> c) & 1)) continue;
        backend.canceller.config.phase_increment[c] = frontend.config.phase_increment[c];
        backend.retune(c);
      }
      source.retuned = 0;
      antenna_changed = false;
      samples.clear();
      frontend.push(word, samples);
      for (const lrx::CfSample& s : samples) {
        if (cf_out) write_sample(cf_out.get(), s);
        if (run_backend) backend.push(s);
      }
    }
    backend.counters.input_overrun = frontend.input_overruns;
  } else {
    std::ifstream input(options.cf);
    if (!input) fail("cannot read " + options.cf);
    std::string line;
    while (std::getline(input, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      if (std::isalpha(static_cast<unsigned char>(line[0]))) {
        // 'enable MASK', 'ant-enable VALUE', 'dma 0|1', 'free CH INDEX' and the canceller's lines apply from the
        // next sample
        std::string key, a, b;
        fields >> key >> a >> b;
        lrx::CancelConfig cancel = backend.canceller.config;
        if (cancel_line(key, a, b, cancel)) {
          backend.set_cancel(cancel);
          if (key == "phase-inc") backend.retune(int(number(a)) & 15);
        } else if (key == "enable") {
          backend.set_enable(uint16_t(number(a)));
        } else if (key == "ant-enable") {
          backend.set_antenna_enable(antenna_enable(number(a)));
        } else if (key == "erasure-ctrl") {
          backend.set_erasure(lrx::ErasureConfig::from_register(uint32_t(number(a))));
        } else if (key == "dma") {
          backend.set_dma_enable(number(a) != 0);
        } else if (key == "free") {
          backend.dma.set_free_index(int(number(a)) & 15, int(number(b)));
        } else {
          fail("bad sample line: " + line);
        }
        continue;
      }
      backend.push(read_sample(line));
    }
  }
  if (run_backend) write_records(options, backend);
  return 0;
}
