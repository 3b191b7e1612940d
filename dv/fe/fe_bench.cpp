// Front end and matched filter against the bit-true model, cycle by cycle
#include "fe_bench.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdlib>
#include <fstream>
#include <sstream>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace fe {

namespace {

constexpr uint64_t MAX_PRINTED_ERRORS = 20;

uint64_t parse_number(const std::string& text) { return std::strtoull(text.c_str(), nullptr, 0); }

// Lane a of a flat port holding NUM_ANTENNAS fields of width bits, sign-extended
int32_t lane_field(uint64_t port, int a, int width, bool is_signed) {
  const uint64_t bits = (port >> (a * width)) & ((uint64_t(1) << width) - 1);
  if (is_signed && (bits >> (width - 1)) & 1) return int32_t(int64_t(bits) - (int64_t(1) << width));
  return int32_t(bits);
}

bool read_words(const std::string& path, std::vector<std::array<int16_t, 4>>& words, int first) {
  std::ifstream adc(path, std::ios::binary);
  if (!adc) return false;
  int16_t pair[2];
  size_t k = 0;
  while (adc.read(reinterpret_cast<char*>(pair), sizeof pair)) {
    if (first == 0) words.push_back({pair[0], pair[1], 0, 0});
    if (first != 0 && k < words.size()) {
      words[k][first] = pair[0];
      words[k][first + 1] = pair[1];
    }
    k++;
  }
  return first == 0 || k == words.size();
}

}  // namespace

bool read_case(const std::string& path, Case& spec) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string key;
    if (!(fields >> key) || key[0] == '#') continue;
    std::string a, b;
    fields >> a >> b;
    if (key == "case") {
      spec.name = a;
    } else if (key == "enable") {
      spec.enable = uint16_t(parse_number(a));
    } else if (key == "increment") {
      spec.increment.at(parse_number(a)) = uint32_t(parse_number(b));
    } else if (key == "adc") {
      spec.adc_path = a;
    } else if (key == "adc_b") {
      spec.adc_b_path = a;
    } else if (key == "antenna_enable") {
      spec.antenna_enable = {uint16_t(parse_number(a)), uint16_t(parse_number(b))};
    } else if (key == "dump") {
      spec.dump_path = a;
    } else if (key == "initial_reset") {
      spec.initial_reset = parse_number(a);
    } else if (key == "first_word_cycle") {
      spec.first_word_cycle = parse_number(a);
    } else if (key == "drain_cycles") {
      spec.drain_cycles = parse_number(a);
    } else if (key == "max_cycles") {
      spec.max_cycles = parse_number(a);
    } else if (key == "adc_during_reset") {
      spec.adc_during_reset = parse_number(a) != 0;
    } else if (key == "check_restart") {
      spec.check_restart = parse_number(a) != 0;
    } else if (key == "reset") {
      spec.resets.push_back({parse_number(a), parse_number(b)});
    } else if (key == "early") {
      spec.early.push_back({parse_number(a), int(parse_number(b))});
    } else if (key == "enable_at") {
      spec.enables.push_back({parse_number(a), uint16_t(parse_number(b))});
    } else if (key == "antenna_at") {
      std::string c;
      fields >> c;
      spec.antenna_enables.push_back({parse_number(a), {uint16_t(parse_number(b)), uint16_t(parse_number(c))}});
    } else {
      std::fprintf(stderr, "unknown case line: %s\n", line.c_str());
      return false;
    }
  }
  return true;
}

uint64_t word_cycle(const Case& spec, uint64_t word) {
  return spec.first_word_cycle + (word * CYCLES_PER_WINDOW + WORDS_PER_WINDOW - 1) / WORDS_PER_WINDOW;
}

Bench::Bench(int argc, char** argv) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  top_ = std::make_unique<Vtb_lrx_fe_chain>(context_.get());
}

Bench::~Bench() {
  if (dump_) std::fclose(dump_);
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

void Bench::error(uint64_t cycle, const char* format, ...) {
  errors_++;
  if (errors_ > MAX_PRINTED_ERRORS) return;
  std::printf("ERROR cycle %" PRIu64 ": ", cycle);
  va_list args;
  va_start(args, format);
  std::vfprintf(stdout, format, args);
  va_end(args);
  std::printf("\n");
}

// Inputs of one cycle
void Bench::drive(uint64_t cycle) {
  const Case& spec = *spec_;
  reset_low_ = cycle < spec.initial_reset;
  for (const ResetEvent& event : spec.resets) {
    if (cycle >= event.cycle && cycle < event.cycle + event.length) reset_low_ = true;
  }
  for (const EnableEvent& event : spec.enables) {
    if (cycle == event.cycle) enable_ = event.enable;
  }
  for (const AntennaEvent& event : spec.antenna_enables) {
    if (cycle == event.cycle) antenna_enable_ = event.enable;
  }

  valid_ = false;
  if (cycle >= spec.first_word_cycle && (spec.adc_during_reset || !reset_low_)) {
    const uint64_t offset = cycle - spec.first_word_cycle;
    const uint64_t word = (offset * WORDS_PER_WINDOW + WORDS_PER_WINDOW - 1) / CYCLES_PER_WINDOW;
    if (word < words_.size() && word_cycle(spec, word) == cycle) {
      valid_ = true;
      adc_ = words_[word];
    }
    for (const EarlyWord& early : spec.early) {
      if (early.word < words_.size() && word_cycle(spec, early.word) + early.spacing == cycle) {
        valid_ = true;
        adc_[0] = int16_t(0x5A5A ^ (early.word * 7919 + early.spacing * 131));
        adc_[1] = int16_t(0xA5A5 ^ (early.word * 104729 + early.spacing * 17));
        adc_[2] = int16_t(0x3C3C ^ (early.word * 6007 + early.spacing * 71));
        adc_[3] = int16_t(0xC3C3 ^ (early.word * 3001 + early.spacing * 29));
      }
    }
  }

  if (dump_ && reset_low_ && !reset_prev_) std::fprintf(dump_, "reset %" PRIu64 "\n", cycle);
  reset_prev_ = reset_low_;

  top_->i_rst_n = !reset_low_;
  top_->i_adc_valid = valid_;
  top_->i_adc_i = uint16_t(adc_[0]);
  top_->i_adc_q = uint16_t(adc_[1]);
  top_->i_adc_b_i = uint16_t(adc_[2]);
  top_->i_adc_b_q = uint16_t(adc_[3]);
  top_->i_enable = enable_;
  top_->i_antenna_enable = uint32_t(antenna_enable_[0]) | (uint32_t(antenna_enable_[1]) << 16);
  for (int c = 0; c < lrx::NUM_CHANNELS; c++) top_->i_phase_increment[c] = spec.increment[c];
}

void Bench::model_reset(uint64_t cycle) {
  frontend_.reset();
  matched_filter_.reset();
  // Outputs due from the reset cycle on are lost with the pipeline
  while (!cf_expected_.empty() && cf_expected_.back().due >= cycle) cf_expected_.pop_back();
  while (!mf_expected_.empty() && mf_expected_.back().due >= cycle) mf_expected_.pop_back();
  cf_since_reset_.fill(0);
  mf_since_reset_.fill(0);
}

// The model takes the word of this cycle as the RTL does at the coming edge
void Bench::model_step(uint64_t cycle) {
  if (reset_low_) {
    model_reset(cycle);
    dropped_prev_ = false;
    return;
  }
  frontend_.config.enable = enable_;
  frontend_.config.antenna_enable = antenna_enable_;
  for (int c = 0; c < lrx::NUM_CHANNELS; c++) frontend_.config.phase_increment[c] = spec_->increment[c];

  dropped_prev_ = false;
  if (!valid_) return;
  lrx::AdcWord word;
  word.cycle = cycle;
  word.i = adc_[0];
  word.q = adc_[1];
  word.b_i = adc_[2];
  word.b_q = adc_[3];
  const uint64_t overruns = frontend_.input_overruns;
  std::vector<lrx::CfSample> out;
  frontend_.push(word, out);
  if (frontend_.input_overruns != overruns) {
    dropped_prev_ = true;
    dropped_++;
    return;
  }
  accepted_++;
  for (size_t j = 0; j < out.size(); j++) {
    const lrx::CfSample& cf = out[j];
    Expected expect;
    expect.due = cycle + CF_FIRST_LATENCY + CF_JOB_CYCLES * j;
    expect.channel = cf.channel;
    expect.period = cf.period;
    expect.lane = cf.lane;
    cf_expected_.push_back(expect);

    const lrx::MfSample mf = matched_filter_.push(cf);
    expect.mf = true;
    expect.due += MF_LATENCY;
    expect.channel = mf.channel;
    expect.period = mf.period;
    expect.lane = mf.lane;
    mf_expected_.push_back(expect);
  }
}

void Bench::compare(bool mf, uint64_t cycle, const Seen& seen) {
  const char* unit = mf ? "matched filter" : "front end";
  std::deque<Expected>& queue = mf ? mf_expected_ : cf_expected_;
  const lrx::Lane& a = seen.lane[lrx::ANTENNA_A];
  const lrx::Lane& b = seen.lane[lrx::ANTENNA_B];
  if (dump_) {
    std::fprintf(dump_, "%s %" PRIu64 " %d %d %d %d %d %d %d %d\n", mf ? "mf" : "cf", cycle, seen.channel,
                 seen.period, a.exponent, a.i, a.q, b.exponent, b.i, b.q);
  }
  if (queue.empty()) {
    error(cycle, "%s output ch %d period %d not expected", unit, seen.channel, seen.period);
    return;
  }
  const Expected expect = queue.front();
  queue.pop_front();
  bool same = seen.channel == expect.channel && seen.period == expect.period;
  for (int k = 0; k < lrx::NUM_ANTENNAS; k++) {
    same = same && seen.lane[k].exponent == expect.lane[k].exponent && seen.lane[k].i == expect.lane[k].i &&
           seen.lane[k].q == expect.lane[k].q;
  }
  if (!same) {
    value_errors_++;
    const lrx::Lane& ea = expect.lane[lrx::ANTENNA_A];
    const lrx::Lane& eb = expect.lane[lrx::ANTENNA_B];
    error(cycle,
          "%s output: seen ch %d period %d A exp %d (%d, %d) B exp %d (%d, %d), model ch %d period %d "
          "A exp %d (%d, %d) B exp %d (%d, %d)",
          unit, seen.channel, seen.period, a.exponent, a.i, a.q, b.exponent, b.i, b.q, expect.channel, expect.period,
          ea.exponent, ea.i, ea.q, eb.exponent, eb.i, eb.q);
  } else {
    (mf ? mf_matched_ : cf_matched_)++;
  }
  if (cycle != expect.due) {
    timing_errors_++;
    error(cycle, "%s output ch %d period %d in cycle %" PRIu64 ", specified cycle %" PRIu64, unit, seen.channel,
          seen.period, cycle, expect.due);
  }
  if (spec_->check_restart) restart_check(mf, seen);
}

// After a reset every channel emits zeros with exponent 0 for 16 periods, and
// the matched filter of zeros is zero
void Bench::restart_check(bool mf, const Seen& seen) {
  int& count = (mf ? mf_since_reset_ : cf_since_reset_)[seen.channel];
  if (count < lrx::CF_BLOCK) {
    for (int k = 0; k < lrx::NUM_ANTENNAS; k++) {
      const lrx::Lane& lane = seen.lane[k];
      if (seen.period != count || lane.exponent != 0 || lane.i != 0 || lane.q != 0) {
        error(0, "%s output %d of ch %d after reset: period %d lane %c exp %d (%d, %d), specified period %d and zero",
              mf ? "matched filter" : "front end", count, seen.channel, seen.period, 'A' + k, lane.exponent, lane.i,
              lane.q, count);
      }
    }
  }
  count++;
}

// Outputs of one cycle, before the edge
void Bench::sample(uint64_t cycle) {
  const bool overrun = top_->o_input_overrun;
  if (overrun) overruns_++;
  if (overrun != dropped_prev_) {
    error(cycle, "o_input_overrun %d, specified %d (a word was %s in the previous cycle)", overrun, dropped_prev_,
          dropped_prev_ ? "dropped" : "not dropped");
  }
  if (reset_low_) return;

  if (top_->o_cf_valid) {
    Seen seen;
    seen.channel = top_->o_cf_channel;
    seen.period = top_->o_cf_period;
    for (int k = 0; k < lrx::NUM_ANTENNAS; k++) {
      seen.lane[k].exponent = lane_field(top_->o_cf_exponent, k, 3, false);
      seen.lane[k].i = lane_field(top_->o_cf_i, k, 12, true);
      seen.lane[k].q = lane_field(top_->o_cf_q, k, 12, true);
    }
    compare(false, cycle, seen);
  }
  if (top_->o_mf_valid) {
    Seen seen;
    seen.channel = top_->o_mf_channel;
    seen.period = top_->o_mf_period;
    for (int k = 0; k < lrx::NUM_ANTENNAS; k++) {
      seen.lane[k].exponent = lane_field(top_->o_mf_exponent, k, 3, false);
      seen.lane[k].i = lane_field(top_->o_mf_i, k, 16, true);
      seen.lane[k].q = lane_field(top_->o_mf_q, k, 16, true);
    }
    compare(true, cycle, seen);
  }
  for (const std::deque<Expected>* queue : {&cf_expected_, &mf_expected_}) {
    if (!queue->empty() && cycle > queue->front().due + LATE_LIMIT) {
      const Expected& expect = queue->front();
      error(cycle, "%s output ch %d period %d due in cycle %" PRIu64 " never came",
            expect.mf ? "matched filter" : "front end", expect.channel, expect.period, expect.due);
      const_cast<std::deque<Expected>*>(queue)->pop_front();
    }
  }
}

int Bench::run(const Case& spec) {
  spec_ = &spec;
  enable_ = spec.enable;
  antenna_enable_ = spec.antenna_enable;

  if (!read_words(spec.adc_path, words_, 0)) {
    std::printf("FAIL: cannot read ADC words %s\n", spec.adc_path.c_str());
    return 1;
  }
  if (words_.empty()) {
    std::printf("FAIL: no ADC words in %s\n", spec.adc_path.c_str());
    return 1;
  }
  if (!spec.adc_b_path.empty() && !read_words(spec.adc_b_path, words_, 2)) {
    std::printf("FAIL: antenna B words %s missing or not as many as antenna A's\n", spec.adc_b_path.c_str());
    return 1;
  }
  if (!spec.dump_path.empty()) {
    dump_ = std::fopen(spec.dump_path.c_str(), "w");
    if (!dump_) {
      std::printf("FAIL: cannot write %s\n", spec.dump_path.c_str());
      return 1;
    }
  }

  const uint64_t end = word_cycle(spec, words_.size() - 1) + spec.drain_cycles;
  const uint64_t watchdog = spec.max_cycles ? spec.max_cycles : end + 1;
  if (end >= watchdog) {
    std::printf("FAIL: watchdog, the case needs %" PRIu64 " cycles and the limit is %" PRIu64 "\n", end, watchdog);
    return 1;
  }

  top_->i_clk = 0;
  uint64_t cycle = 0;
  for (; cycle < end && !context_->gotFinish(); cycle++) {
    drive(cycle);
    top_->i_clk = 0;
    top_->eval();
    if (reset_low_) model_reset(cycle);
    sample(cycle);
    model_step(cycle);
    top_->i_clk = 1;
    top_->eval();
  }
  if (context_->gotFinish()) error(cycle, "simulation stopped by $finish or an assertion");
  for (const Expected& expect : cf_expected_) {
    error(cycle, "front end output ch %d period %d due in cycle %" PRIu64 " never came", expect.channel, expect.period,
          expect.due);
  }
  for (const Expected& expect : mf_expected_) {
    error(cycle, "matched filter output ch %d period %d due in cycle %" PRIu64 " never came", expect.channel,
          expect.period, expect.due);
  }
  if (cf_matched_ == 0 || mf_matched_ == 0) error(cycle, "no output was compared");

  if (dump_) {
    std::fprintf(dump_, "summary %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64 " %" PRIu64 "\n", accepted_, dropped_,
                 overruns_, errors_, cycle);
  }
  std::printf("%s: %" PRIu64 " cycles, %" PRIu64 " words accepted, %" PRIu64 " dropped, %" PRIu64
              " overrun pulses, %" PRIu64 " front-end and %" PRIu64 " matched-filter outputs matched\n",
              spec.name.c_str(), cycle, accepted_, dropped_, overruns_, cf_matched_, mf_matched_);
  if (errors_) {
    std::printf("FAIL: %s: %" PRIu64 " errors (%" PRIu64 " value mismatches, %" PRIu64 " off the specified cycle)\n",
                spec.name.c_str(), errors_, value_errors_, timing_errors_);
    return 1;
  }
  std::printf("%s: exact match\n", spec.name.c_str());
  return 0;
}

}  // namespace fe
