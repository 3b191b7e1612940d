// ANT_ENABLE writes swept around the burst starts of twelve channels, checked at the ports
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "adc_source.h"
#include "apb_driver.h"
#include "axi_memory.h"
#include "bench.h"
#include "case_file.h"
#include "host.h"
#include "lrx_model.h"
#include "lrx_regs.h"

namespace {

constexpr int kResetCycles = 16;
constexpr uint64_t kPollCycles = 20000;
constexpr uint64_t kDrainCycles = 60000;
constexpr uint32_t kRingArea = 0x80000000u;
constexpr uint32_t kRingStride = 0x00100000u;

// The burst detector evaluates a sample 6 cycles after its i_valid cycle,
// which is the cycle the matched filter emits it (Design specification,
// sections Burst detector and Tokens between units)
constexpr int kEvalDelay = 6;

// Write words of the sweep, one channel each, counted from the first word
// whose write the firing sample no longer sees by the specification's timing
const int kOffsets[] = {-400, 3, -60, 8, -8, 60, -3, 400, -2, 2, -1, 0};
// Writes this many words or more from that point must give the new set
// before and the old set after
constexpr int kWellAway = 20;

constexpr unsigned kNewSet = 1;  // A alone
constexpr unsigned kOldSet = 3;  // both

// A write of ANT_ENABLE: the word it lands before, and the cycle from which
// the units see it
struct Write {
  int channel = 0;
  uint64_t word = 0;
  uint64_t seen_from = 0;
  uint32_t value = 0;
};

// Front end and back end of the bit-true model. The front end takes an
// ANT_ENABLE write from the next word. The burst detector takes it per
// sample, and a sample sees an antenna only if it is enabled from the
// sample's i_valid cycle to its evaluation.
class SweepModel {
 public:
  void reset(const CaseFile &cases, uint32_t ant_enable) {
    frontend_.reset();
    frontend_.config = lrx::FrontendConfig{};
    lrx::BackendConfig config;
    config.enable = 0;
    config.dma.enable = false;
    config.station_time_base = Bench::kStationTimeBase;
    for (const CaseChannel &channel : cases.channels) config.dma.ring_log2_slots[channel.number] = channel.ring_log2;
    backend_ = std::make_unique<lrx::Backend>(config);
    writes_.clear();
    writes_.push_back({0, 0, 0, ant_enable});
    fires_.clear();
  }

  void set_register(const std::string &name, uint32_t value) {
    lrx::BurstDetectConfig &burst = backend_->burst_detect.config;
    if (name == "SQUELCH_OPEN") burst.squelch_open = int(value);
    if (name == "SQUELCH_CLOSE") burst.squelch_close = int(value);
  }
  void set_phase_increment(int channel, uint32_t value) { frontend_.config.phase_increment[channel] = value; }
  void set_enable(uint16_t mask) {
    frontend_.config.enable = mask;
    backend_->set_enable(mask);
  }
  void set_dma(bool enable) { backend_->set_dma_enable(enable); }
  // Writes in cycle order
  void add_write(const Write &write) { writes_.push_back(write); }

  void push(uint64_t cycle, const AdcWord &word) {
    frontend_.config.antenna_enable = fields(value_at(cycle));
    lrx::AdcWord input;
    input.cycle = cycle;
    input.i = word.i;
    input.q = word.q;
    input.b_i = word.b_i;
    input.b_q = word.b_q;
    samples_.clear();
    frontend_.push(input, samples_);
    for (const lrx::CfSample &sample : samples_) {
      const uint64_t valid = sample.cycle + lrx::MF_LATENCY;
      backend_->set_antenna_enable(fields(value_at(valid) & value_at(valid + kEvalDelay)));
      backend_->push(sample);
      const lrx::BurstObservation &seen = backend_->burst_detect.last;
      if (seen.fire && seen.channel == sample.channel) fires_.push_back({sample.channel, valid, seen});
    }
  }

  struct Fire {
    int channel;
    uint64_t valid_cycle;
    lrx::BurstObservation seen;
  };
  const std::vector<Fire> &fires() const { return fires_; }
  const std::vector<lrx::Record> &records() const { return backend_->records; }

 private:
  static std::array<uint16_t, lrx::NUM_ANTENNAS> fields(uint32_t value) {
    return {uint16_t(value), uint16_t(value >> 16)};
  }
  uint32_t value_at(uint64_t cycle) const {
    uint32_t value = writes_.front().value;
    for (const Write &write : writes_) {
      if (write.seen_from <= cycle) value = write.value;
    }
    return value;
  }

  lrx::Frontend frontend_;
  std::unique_ptr<lrx::Backend> backend_;
  std::vector<lrx::CfSample> samples_;
  std::vector<Write> writes_;
  std::vector<Fire> fires_;
};

// ADC words of both antennas, as the source reads them
std::vector<AdcWord> read_words(const std::string &path_a, const std::string &path_b) {
  std::vector<AdcWord> words;
  std::ifstream file_a(path_a, std::ios::binary);
  std::ifstream file_b(path_b, std::ios::binary);
  int16_t pair_a[2];
  int16_t pair_b[2];
  while (file_a.read(reinterpret_cast<char *>(pair_a), sizeof pair_a) &&
         file_b.read(reinterpret_cast<char *>(pair_b), sizeof pair_b)) {
    words.push_back({pair_a[0], pair_a[1], pair_b[0], pair_b[1]});
  }
  return words;
}

class SweepTest {
 public:
  SweepTest(int argc, char **argv, const CaseFile &cases, const std::string &adc_path, const std::string &adc_b_path)
      : bench_(argc, argv, "e2e_" + cases.name, cases.adc_words * 100 / 7 + kDrainCycles + 200000), apb_(bench_),
        memory_(bench_), host_(bench_, apb_, memory_), case_(cases), words_(read_words(adc_path, adc_b_path)) {
    bench_.add_agent(&adc_);
    bench_.add_agent(&apb_);
    bench_.add_agent(&memory_);
    if (!adc_.load(adc_path) || adc_.words_total() != case_.adc_words || !adc_.load_b(adc_b_path) ||
        adc_.words_b_total() != case_.adc_words) {
      bench_.abort_run("ADC words of " + adc_path + " or " + adc_b_path + " missing or not as many as the case says");
    }
    if (case_.channels.size() != std::size(kOffsets)) bench_.abort_run("the case needs one channel per offset");
    for (const auto &entry : case_.registers) {
      if (entry.first == "ANT_ENABLE") ant_enable_ = entry.second;
    }
    adc_.set_observer([this](uint64_t cycle, const AdcWord &word) {
      bench_.check(cycle == adc_.word_cycle(adc_.words_sent() - 1), "word %llu not on its paced cycle",
                   (unsigned long long)(adc_.words_sent() - 1));
      model_.push(cycle, word);
    });
    model_.reset(case_, 0x0000FFFFu);
  }

  int run() {
    bench_.set_reset(true);
    bench_.step(kResetCycles);
    adc_.start();
    bench_.set_reset(false);
    bench_.step();
    configure();
    plan();

    for (const Write &write : writes_) {
      while (adc_.words_sent() < write.word || adc_.cycles_to_next_word() != 3) advance();
      auto transfer = apb_.submit(true, LRX_ANT_ENABLE, write.value);
      while (!transfer->done) advance();
      bench_.check(!transfer->slverr && transfer->complete_cycle + 1 == write.seen_from,
                   "channel %d: ANT_ENABLE write not placed right before word %llu", write.channel,
                   (unsigned long long)write.word);
    }
    while (adc_.words_sent() < case_.adc_words) advance();
    const uint64_t end = bench_.cycle() + kDrainCycles;
    while (bench_.cycle() < end) advance();
    host_.poll();

    check();
    return bench_.finish();
  }

 private:
  void advance() {
    bench_.step();
    if (bench_.cycle() - last_poll_ >= kPollCycles) {
      host_.poll();
      last_poll_ = bench_.cycle();
    }
  }

  uint32_t ring_base(int channel) const { return kRingArea + uint32_t(channel) * kRingStride; }

  void configure() {
    const std::map<std::string, uint32_t> addresses = {{"SQUELCH_OPEN", LRX_SQUELCH_OPEN},
                                                       {"SQUELCH_CLOSE", LRX_SQUELCH_CLOSE},
                                                       {"ANT_ENABLE", LRX_ANT_ENABLE}};
    for (const auto &entry : case_.registers) {
      if (!addresses.count(entry.first)) bench_.abort_run("case sets register " + entry.first);
      apb_.write_ok(addresses.at(entry.first), entry.second);
      model_.set_register(entry.first, entry.second);
    }
    model_.add_write({-1, 0, bench_.cycle(), ant_enable_});
    uint32_t enable = 0;
    for (const CaseChannel &channel : case_.channels) {
      host_.setup_ring(channel.number, ring_base(channel.number), channel.ring_log2);
      apb_.write_ok(LRX_PHASE_INC(channel.number), channel.phase_increment);
      model_.set_phase_increment(channel.number, channel.phase_increment);
      enable |= 1u << channel.number;
    }
    host_.enable_dma(true);
    model_.set_dma(true);
    while (adc_.cycles_to_next_word() != 3) bench_.step();
    apb_.write_ok(LRX_CHAN_ENABLE, enable);
    model_.set_enable(uint16_t(enable));
    enable_word_ = adc_.words_sent();
  }

  // Burst starts from a model run over the whole case with B left enabled,
  // then one write per channel at its offset from the first word whose write
  // the firing sample does not see
  void plan() {
    SweepModel dry;
    dry.reset(case_, 0x0000FFFFu);
    for (const auto &entry : case_.registers) dry.set_register(entry.first, entry.second);
    dry.add_write({-1, 0, 0, ant_enable_});
    for (const CaseChannel &channel : case_.channels) dry.set_phase_increment(channel.number, channel.phase_increment);
    dry.set_dma(true);
    uint32_t enable = 0;
    for (const CaseChannel &channel : case_.channels) enable |= 1u << channel.number;
    // The run stops 20 periods after the last channel's first burst start
    uint64_t stop = words_.size();
    for (uint64_t index = 0; index < stop; index++) {
      if (index == enable_word_) dry.set_enable(uint16_t(enable));
      dry.push(adc_.word_cycle(index), words_[index]);
      uint32_t fired = 0;
      for (const auto &fire : dry.fires()) fired |= 1u << fire.channel;
      if (fired == enable && stop == words_.size()) stop = std::min<uint64_t>(stop, index + 20 * 600);
    }

    uint32_t value = ant_enable_;
    for (size_t n = 0; n < case_.channels.size(); n++) {
      const int channel = case_.channels[n].number;
      std::vector<SweepModel::Fire> fires;
      for (const auto &fire : dry.fires()) {
        if (fire.channel == channel) fires.push_back(fire);
      }
      if (fires.empty()) {
        bench_.error("channel %d: no burst start in the model", channel);
        continue;
      }
      // The burst must start on A's ramp, so that disabling B does not move it
      const SweepModel::Fire &fire = fires.front();
      bench_.check(fire.seen.above[lrx::ANTENNA_A] && fire.seen.weights.mask == int(kOldSet),
                   "channel %d: the burst starts without A's ramp or without both antennas (mask %d)", channel,
                   fire.seen.weights.mask);
      uint64_t first_unseen = 0;
      while (adc_.word_cycle(first_unseen) - 1 <= fire.valid_cycle + kEvalDelay) first_unseen++;
      Sweep point;
      point.channel = channel;
      point.offset = kOffsets[n];
      point.valid_cycle = fire.valid_cycle;
      point.word = uint64_t(int64_t(first_unseen) + point.offset);
      sweep_.push_back(point);
    }
    std::sort(sweep_.begin(), sweep_.end(), [](const Sweep &a, const Sweep &b) { return a.word < b.word; });
    for (const Sweep &point : sweep_) {
      value &= ~(1u << (16 + point.channel));
      // The write's access cycle is two cycles before its word, and the
      // units see it from the next cycle
      const Write write{point.channel, point.word, adc_.word_cycle(point.word) - 1, value};
      if (!writes_.empty() && write.word <= writes_.back().word + 1) {
        bench_.error("channel %d: its write falls on the word of another", point.channel);
      }
      writes_.push_back(write);
      model_.add_write(write);
    }
    std::sort(sweep_.begin(), sweep_.end(), [](const Sweep &a, const Sweep &b) { return a.offset < b.offset; });
  }

  void check() {
    // The model's burst starts must be those planned
    for (const Sweep &point : sweep_) {
      int starts = 0;
      for (const auto &fire : model_.fires()) {
        if (fire.channel != point.channel) continue;
        starts++;
        bench_.check(fire.valid_cycle == point.valid_cycle, "channel %d: the burst start moved in the model",
                     point.channel);
      }
      bench_.check(starts == 1, "channel %d: %d burst starts in the model", point.channel, starts);
    }

    int switches = 0;
    int previous = 0;
    for (const Sweep &point : sweep_) {
      const int channel = point.channel;
      const std::vector<Record> &found = host_.records(channel);
      std::vector<const lrx::Record *> expected;
      for (const lrx::Record &record : model_.records()) {
        if (record.channel == channel) expected.push_back(&record);
      }
      const CaseFrame *frame = nullptr;
      for (const CaseFrame &candidate : case_.frames) {
        if (candidate.channel == channel) frame = &candidate;
      }
      if (found.size() != 1 || expected.size() != 1 || frame == nullptr) {
        bench_.error("channel %d: %zu records, the model gives %zu, the case sends one frame", channel, found.size(),
                     expected.size());
        continue;
      }
      const Record &record = found.front();
      const lrx::Record &reference = *expected.front();

      // The frame as sent, and the model's record byte for byte
      bench_.check(record.length == frame->length && record.frame_type == frame->frame_type &&
                       record.frame_sequence == frame->sequence && record.payload == frame->payload &&
                       record.close_status() == 0 && !record.failed_codeword(),
                   "channel %d: the frame was not received as sent (%s)", channel, record.describe().c_str());
      const bool same_header = std::memcmp(record.header.data(), reference.bytes.data(), Host::kHeaderBytes) == 0;
      const bool same_payload =
          std::equal(record.payload.begin(), record.payload.end(), reference.bytes.begin() + Host::kHeaderBytes) &&
          record.payload.size() + Host::kHeaderBytes == reference.bytes.size();
      bench_.check(same_header && same_payload, "channel %d: the record differs from the model's (%s)", channel,
                   record.describe().c_str());

      // The old set or the new one, the new one for a write well before the
      // burst start and the old one well after it, with one switch over the sweep
      const int mask = record.antennas;
      bench_.check(mask == int(kNewSet) || mask == int(kOldSet), "channel %d: antennas 0x%X, neither set", channel,
                   mask);
      if (point.offset <= -kWellAway) {
        bench_.check(mask == int(kNewSet), "channel %d: write %d words ahead of the switch point, antennas 0x%X",
                     channel, -point.offset, mask);
      }
      if (point.offset >= kWellAway) {
        bench_.check(mask == int(kOldSet), "channel %d: write %d words after the switch point, antennas 0x%X",
                     channel, point.offset, mask);
      }
      if (previous && mask != previous) switches++;
      previous = mask;
      const int64_t lead = int64_t(point.valid_cycle + kEvalDelay) - int64_t(adc_.word_cycle(point.word) - 1);
      bench_.note("channel %d: write at word offset %d, seen %lld cycles before the evaluation cycle, antennas 0x%X, "
                  "shift %u",
                  channel, point.offset, (long long)lead, mask, record.weight_shift);
    }
    bench_.check(switches == 1, "the antennas switched %d times over the sweep", switches);
  }

  struct Sweep {
    int channel = 0;
    int offset = 0;
    uint64_t valid_cycle = 0;
    uint64_t word = 0;
  };

  Bench bench_;
  AdcSource adc_;
  ApbDriver apb_;
  AxiMemory memory_;
  Host host_;
  const CaseFile &case_;
  std::vector<AdcWord> words_;
  SweepModel model_;
  uint32_t ant_enable_ = 0x0000FFFFu;
  uint64_t enable_word_ = 0;
  uint64_t last_poll_ = 0;
  std::vector<Sweep> sweep_;
  std::vector<Write> writes_;
};

}  // namespace

int main(int argc, char **argv) {
  std::string case_path;
  std::string adc_path;
  std::string adc_b_path;
  for (int n = 1; n < argc; n++) {
    const std::string arg = argv[n];
    if (arg.rfind("+case+", 0) == 0) case_path = arg.substr(6);
    if (arg.rfind("+adc+", 0) == 0) adc_path = arg.substr(5);
    if (arg.rfind("+adc_b+", 0) == 0) adc_b_path = arg.substr(7);
  }
  CaseFile cases;
  const std::string problem = case_path.empty() ? "no +case+<file>" : cases.load(case_path);
  if (!problem.empty() || adc_path.empty() || adc_b_path.empty()) {
    std::printf("FAIL: %s\n", problem.empty() ? "no +adc+<file> or +adc_b+<file>" : problem.c_str());
    return 1;
  }
  SweepTest test(argc, argv, cases, adc_path, adc_b_path);
  return test.run();
}
