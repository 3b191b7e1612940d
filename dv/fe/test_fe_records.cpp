// Record time stamps of bursts that start in consecutive output periods, through lrx_top
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "adc_source.h"
#include "apb_driver.h"
#include "axi_memory.h"
#include "bench.h"
#include "host.h"
#include "lrx_regs.h"

namespace {

constexpr int kChannels = 16;
constexpr int kWordsPerPeriod = 600;
constexpr int kResetCycles = 16;
constexpr uint64_t kPollCycles = 20000;
constexpr uint64_t kDrainCycles = 400000;
constexpr uint32_t kRingArea = 0x80000000u;
constexpr uint32_t kRingStride = 0x00100000u;

// The matched filter output with period index q is centred on accepted word
// 600*q - 26098.5 (Design specification, section Front end)
constexpr double kMatchedFilterWord = 26098.5;

struct Burst {
  int channel = 0;
  uint32_t increment = 0;
  uint64_t start_word = 0;
  double sync_word = 0;
  int length = 0, frame_type = 0, sequence = 0;
  std::vector<uint8_t> payload;
};

struct Case {
  uint64_t words = 0;
  std::vector<Burst> bursts;
};

bool read_case(const std::string &path, Case &spec) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string key;
    fields >> key;
    if (key == "words") {
      fields >> spec.words;
    } else if (key == "channel") {
      Burst burst;
      std::string name, hex;
      fields >> burst.channel >> name >> hex;
      burst.increment = uint32_t(std::strtoul(hex.c_str(), nullptr, 0));
      fields >> name >> burst.start_word >> name >> burst.sync_word >> name >> burst.length >> name >>
          burst.frame_type >> name >> burst.sequence >> name >> hex;
      for (size_t n = 0; n + 1 < hex.size(); n += 2) burst.payload.push_back(uint8_t(std::stoul(hex.substr(n, 2), nullptr, 16)));
      spec.bursts.push_back(burst);
    }
  }
  return spec.words > 0 && int(spec.bursts.size()) == kChannels;
}

std::string plusarg(int argc, char **argv, const std::string &name) {
  const std::string prefix = "+" + name + "+";
  for (int k = 1; k < argc; k++) {
    const std::string arg = argv[k];
    if (arg.rfind(prefix, 0) == 0) return arg.substr(prefix.size());
  }
  return "";
}

class RecordsTest {
 public:
  RecordsTest(int argc, char **argv, const Case &spec, const std::string &adc_path)
      : bench_(argc, argv, "fe_timestamp_records", spec.words * 100 / 7 + kDrainCycles + 100000),
        apb_(bench_),
        memory_(bench_),
        host_(bench_, apb_, memory_),
        case_(spec) {
    bench_.add_agent(&adc_);
    bench_.add_agent(&apb_);
    bench_.add_agent(&memory_);
    if (!adc_.load(adc_path) || adc_.words_total() != spec.words) {
      bench_.abort_run("ADC words of " + adc_path + " missing or not as many as the case says");
    }
  }

  int run() {
    bench_.set_reset(true);
    bench_.step(kResetCycles);
    while (adc_.running() && adc_.cycles_to_next_word() != 0) bench_.step();
    adc_.start();
    bench_.set_reset(false);
    bench_.step();
    origin_ = adc_.words_sent() - 1;

    for (const Burst &burst : case_.bursts) {
      host_.setup_ring(burst.channel, kRingArea + uint32_t(burst.channel) * kRingStride, 0);
      apb_.write_ok(LRX_PHASE_INC(burst.channel), burst.increment);
    }
    host_.enable_dma(true);
    apb_.write_ok(LRX_CHAN_ENABLE, 0xFFFFu);

    while (adc_.words_sent() < case_.words) poll_step();
    const uint64_t end = bench_.cycle() + kDrainCycles;
    while (bench_.cycle() < end && int(host_.all_records().size()) < kChannels) poll_step();
    host_.poll();
    check();
    return bench_.finish();
  }

 private:
  void poll_step() {
    bench_.step();
    if (bench_.cycle() - last_poll_ >= kPollCycles) {
      host_.poll();
      last_poll_ = bench_.cycle();
    }
  }

  // Cycle of the decimation word that ends output period p
  uint64_t period_end_cycle(int64_t period) const {
    return adc_.word_cycle(origin_ + uint64_t(period * kWordsPerPeriod + kWordsPerPeriod - 1));
  }

  void check() {
    std::vector<int64_t> periods(kChannels, -1);
    std::vector<uint64_t> stamps(kChannels, 0);
    for (const Burst &burst : case_.bursts) {
      const std::vector<Record> &records = host_.records(burst.channel);
      if (records.size() != 1) {
        bench_.error("channel %d: %zu records, expected 1", burst.channel, records.size());
        continue;
      }
      const Record &record = records[0];
      bench_.check(record.length == burst.length && record.frame_type == burst.frame_type &&
                       record.frame_sequence == burst.sequence && record.channel_field == burst.channel &&
                       record.close_status() == 0 && record.payload == burst.payload,
                   "channel %d: record differs from the sent frame (%s)", burst.channel, record.describe().c_str());

      // The ring entry of period p is written when p first leaves the matched
      // filter, a fixed number of cycles after the decimation word of p
      const uint64_t stamp = record.time_stamp - Bench::kStationTimeBase;
      const int64_t sync_period =
          std::llround((burst.sync_word - double(origin_) + kMatchedFilterWord) / kWordsPerPeriod);
      int64_t period = -1;
      for (int64_t p = sync_period - 3; p <= sync_period + 3; p++) {
        if (p >= 0 && stamp >= period_end_cycle(p) && stamp < period_end_cycle(p + 1)) period = p;
      }
      bench_.check(period >= sync_period - 1 && period <= sync_period + 1,
                   "channel %d: time stamp at cycle %" PRIu64 " is in period %" PRId64
                   ", the last sync symbol is centred at the matched filter output in period %" PRId64,
                   burst.channel, stamp, period, sync_period);
      periods[burst.channel] = period;
      stamps[burst.channel] = stamp;
      bench_.note("channel %d: burst from word %" PRIu64 ", time stamp cycle %" PRIu64 " in period %" PRId64
                  " (%" PRIu64 " cycles after its decimation word), sync symbol period %" PRId64,
                  burst.channel, burst.start_word, stamp, period, period >= 0 ? stamp - period_end_cycle(period) : 0,
                  sync_period);
    }
    for (int c = 1; c < kChannels; c++) {
      if (periods[c] < 0 || periods[c - 1] < 0) continue;
      bench_.check(periods[c] - periods[c - 1] == 1, "channel %d: time stamp period %" PRId64
                   " after %" PRId64 " on channel %d, one period later expected", c, periods[c], periods[c - 1], c - 1);
      const uint64_t step = period_end_cycle(periods[c]) - period_end_cycle(periods[c - 1]);
      bench_.check(stamps[c] - stamps[c - 1] == step,
                   "channel %d: time stamp %" PRIu64 " cycles after channel %d's, the period lasts %" PRIu64, c,
                   stamps[c] - stamps[c - 1], c - 1, step);
    }
  }

  Bench bench_;
  AdcSource adc_;
  ApbDriver apb_;
  AxiMemory memory_;
  Host host_;
  const Case &case_;
  uint64_t origin_ = 0;
  uint64_t last_poll_ = 0;
};

}  // namespace

int main(int argc, char **argv) {
  Case spec;
  const std::string path = plusarg(argc, argv, "case");
  if (!read_case(path, spec)) {
    std::printf("FAIL: no readable case, give +case+<file>\n");
    return 1;
  }
  RecordsTest test(argc, argv, spec, plusarg(argc, argv, "adc"));
  return test.run();
}
