// End-to-end tests: bursts from ADC words to records in host memory, one case file each
#include <algorithm>
#include <cmath>
#include <cstring>
#include <cstdio>
#include <map>
#include <memory>
#include <string>

#include "adc_source.h"
#include "apb_driver.h"
#include "axi_memory.h"
#include "bench.h"
#include "case_file.h"
#include "host.h"
#include "lrx_model.h"
#include "lrx_regs.h"
#include "register_map.h"

namespace {

constexpr int kWordsPerPeriod = 600;
constexpr double kSymbolRate = 10500.0;
constexpr int kResetCycles = 16;
constexpr uint64_t kPollCycles = 20000;
constexpr uint32_t kRingArea = 0x80000000u;
constexpr uint32_t kRingStride = 0x00100000u;
// A gross check only, against a wrong sign, sector or unwrap branch (656 Hz).
// The exact value comes from the model, and the estimate at the last sync
// symbol of a short burst at 25 dB can be 60 Hz off.
constexpr double kFrequencyTolerance = 150.0;
// Two antennas' powers at 35 dB and above against their gain difference, in
// units of 1/256 octave (0.75 dB). The log is piecewise linear and the
// average runs over about four symbols.
constexpr int kPowerTolerance = 64;

// The matched filter output with period index q is centred on accepted
// word 600*q - 26098.5 (Design specification, section Front end)
constexpr double kMatchedFilterWord = 26098.5;
constexpr uint64_t kMatchedFilterCycles = 174;
// Periods by which a victim's samples are delayed before its matched filter
// (Interface specification, section Interference canceller settings)
constexpr int kCancelDelay = 48;
constexpr int kSamplesPerSymbol = 4;

// Frame accounting bound (Interface specification, section Frame
// accounting): 3,600 cycles after the matched filter emits the last support
// sample of the frame's last symbol as received, plus 12 times the longest
// AXI stall of the memory. The model gives that sample. On the sent frame it
// is the one two samples after the symbol's centre, rounded up to the sample
// grid, which the notes compare it with.
constexpr double kLastSampleOffset = 2.0;
constexpr uint64_t kAccountingBound = 3600;
constexpr uint64_t kStallTimes = 12;
constexpr double kPeriodCycles = kWordsPerPeriod * 100.0 / 7.0;

// ERASURE_CTRL at reset: disabled, threshold 2, at most 4 candidates
// (Interface specification, section Register map)
constexpr uint32_t kErasureCtrlReset = 0x420;

// Slow host: consumed slots are freed this long after they were read
constexpr uint64_t kFreeDelay = 30000;

const char *kCounterNames[] = {"CNT_BURSTS",  "CNT_LOCKS",   "CNT_RECORDS",   "CNT_CRC_FAIL",
                               "CNT_CAND_OVERFLOW", "CNT_RING_FULL", "CNT_OVERRUN", "CNT_ABORTED",
                               "CNT_FAILED_CW", "CNT_BUS_ERROR", "CNT_ERRATA_CW", "CNT_CONFLICT"};
constexpr int kCounters = 12;
constexpr int kFailedCw = 8;
constexpr int kBusError = 9;
constexpr int kErrataCw = 10;
constexpr int kConflict = 11;

struct Counts {
  uint32_t value[kCounters] = {};
};

const char *header_field(int offset) {
  static const struct {
    int end;
    const char *name;
  } fields[] = {{8, "time stamp"},  {10, "length"},         {11, "frame type and weight"},
                {12, "frame sequence"},       {13, "channel and antennas"}, {14, "status"},
                {16, "power A"},    {18, "timing"},         {20, "frequency"},
                {22, "corrected"},  {24, "failed codewords"}, {26, "payload bytes"},
                {28, "power B"},    {32, "sequence"}};
  for (const auto &field : fields) {
    if (offset < field.end) return field.name;
  }
  return "?";
}

// Bit-true model of the whole chain, fed with every ADC word the block takes
// and configured at the same word boundaries as the block. With antenna A
// alone it sees zero words on B and keeps B disabled whatever is written.
// Without cancellation it keeps every channel's CANCEL_CTRL at its reset value.
class ChainModel {
 public:
  explicit ChainModel(bool antenna_a_alone = false, bool without_cancel = false)
      : antenna_a_alone_(antenna_a_alone), without_cancel_(without_cancel) {}

  void reset(const CaseFile &cases) {
    frontend_.reset();
    frontend_.config = lrx::FrontendConfig{};
    lrx::BackendConfig config;
    config.enable = 0;
    config.dma.enable = false;
    config.station_time_base = Bench::kStationTimeBase;
    for (const CaseChannel &channel : cases.channels) config.dma.ring_log2_slots[channel.number] = channel.ring_log2;
    // The host frees slots late, and the model follows its RING_FREE writes
    config.dma.auto_free = false;
    backend_ = std::make_unique<lrx::Backend>(config);
    for (auto &floors : fire_floors_) floors.clear();
    for (auto &closed : fire_closed_) closed.clear();
    armed_.fill(false);
    seen_open_.fill(false);
    sample_.fill(0);
    calm_.fill(0);
    bursts_.fill(0);
    lock_sample_.fill(-1);
    rise_sample_.fill(-1);
    wait_sample_.fill(-1);
    open_sample_.fill(-1);
    armed_at_open_.fill(false);
    calm_in_frame_.fill(false);
    record_ends_.clear();
    for (auto &ends : drop_ends_) ends.clear();
    open_.fill(false);
    dropping_.fill(false);
    set_antenna_enable(kAntEnableReset);
    cancel_ = lrx::CancelConfig{};
    set_cancel_step(kCancelStepReset);
  }
  bool set_register(const std::string &name, uint32_t value) {
    lrx::BurstDetectConfig &burst = backend_->burst_detect.config;
    if (name == "RAMP_DELTA") burst.ramp_delta = int(value);
    else if (name == "SQUELCH_OPEN") burst.squelch_open = int(value);
    else if (name == "SQUELCH_CLOSE") burst.squelch_close = int(value);
    else if (name == "SQUELCH_HANG") burst.squelch_hang = int(value);
    else if (name == "BRIDGE_TIME") burst.bridge_time = int(value);
    else if (name == "NOISE_SHIFT") burst.noise_shift = int(value);
    else if (name == "SYNC_THRESHOLD") backend_->frame_sync.sync_threshold = int(value);
    else if (name == "SEARCH_LENGTH") backend_->frame_sync.search_length = int(value);
    else if (name == "ANT_ENABLE") set_antenna_enable(value);
    else if (name == "ERASURE_CTRL") backend_->set_erasure(lrx::ErasureConfig::from_register(value));
    else if (name == "CANCEL_STEP") set_cancel_step(value);
    else return false;
    return true;
  }
  // ANT_ENABLE: A enables in bits 15:0, B enables in bits 31:16
  void set_antenna_enable(uint32_t value) {
    const std::array<uint16_t, lrx::NUM_ANTENNAS> fields = {uint16_t(value),
                                                            uint16_t(antenna_a_alone_ ? 0 : value >> 16)};
    frontend_.config.antenna_enable = fields;
    backend_->set_antenna_enable(fields);
  }
  void set_free(int channel, uint16_t index) { backend_->dma.set_free_index(channel, index); }
  // A PHASE_INC write also retunes the canceller of the victims of which the
  // channel is the victim or the source
  void set_phase_increment(int channel, uint32_t value) {
    frontend_.config.phase_increment[channel] = value;
    cancel_.phase_increment[size_t(channel)] = value;
    backend_->set_cancel(cancel_);
    backend_->retune(channel);
  }
  void set_cancel_step(uint32_t value) {
    cancel_.step_fast = int(value & LRX_CANCEL_STEP_FAST_MASK) >> LRX_CANCEL_STEP_FAST_SHIFT;
    cancel_.step_slow = int(value & LRX_CANCEL_STEP_SLOW_MASK) >> LRX_CANCEL_STEP_SLOW_SHIFT;
    backend_->set_cancel(cancel_);
  }
  // CANCEL_CTRL of one channel, taken by the canceller at the channel's next rising enable
  void set_cancel_ctrl(int channel, uint32_t value) {
    if (without_cancel_) return;
    const uint16_t bit = uint16_t(1u << channel);
    cancel_.enable = uint16_t((cancel_.enable & ~bit) | (value & LRX_CANCEL_CTRL_ENABLE_MASK ? bit : 0));
    cancel_.source[size_t(channel)] = int(value & LRX_CANCEL_CTRL_SOURCE_MASK) >> LRX_CANCEL_CTRL_SOURCE_SHIFT;
    backend_->set_cancel(cancel_);
  }
  uint16_t cancel_saturated() const { return backend_->canceller.saturated; }
  // A disable aborts the channel's open frame in the write's cycle
  void set_enable(uint16_t mask, uint64_t cycle) {
    for (int channel = 0; channel < lrx::NUM_CHANNELS; channel++) {
      if ((mask & ~enable_) >> channel & 1) sample_[channel] = 0;
    }
    enable_ = mask;
    frontend_.config.enable = mask;
    backend_->set_enable(mask);
    for (int channel = 0; channel < lrx::NUM_CHANNELS; channel++) note_ends(channel, cycle);
  }
  void set_dma(bool enable) { backend_->set_dma_enable(enable); }
  void push(uint64_t cycle, const AdcWord &word) {
    lrx::AdcWord input;
    input.cycle = cycle;
    input.i = word.i;
    input.q = word.q;
    input.b_i = antenna_a_alone_ ? 0 : word.b_i;
    input.b_q = antenna_a_alone_ ? 0 : word.b_q;
    samples_.clear();
    frontend_.push(input, samples_);
    for (const lrx::CfSample &sample : samples_) {
      const int channel = sample.channel;
      const uint64_t bursts = backend_->counters.bursts[channel];
      const uint64_t drops = backend_->counters.ring_full[channel];
      const bool frame_open = backend_->frame_sync.frame_open(channel);
      backend_->push(sample);
      const lrx::BurstObservation &seen = backend_->burst_detect.last;
      if (backend_->counters.bursts[channel] != bursts) {
        fire_floors_[channel].push_back(seen.floor);
        fire_closed_[channel].push_back(!seen.squelch);
      }
      if (seen.channel == channel && (enable_ >> channel & 1)) {
        if (frame_open && !seen_open_[channel]) armed_at_open_[channel] = armed_[channel];
        if (frame_open && seen.warm_any && !seen.squelch && seen.calm == 16) calm_in_frame_[channel] = true;
        armed_[channel] = seen.armed;
        seen_open_[channel] = frame_open;
        note_rise(channel, frame_open, backend_->counters.bursts[channel] != bursts);
      }
      if (backend_->counters.ring_full[sample.channel] != drops) dropping_[sample.channel] = true;
      note_ends(sample.channel, sample.cycle + lrx::MF_LATENCY);
    }
  }
  // Frame ends as received: the cycle in which the matched filter emits the
  // last support sample of the frame's last symbol, or the cycle of its
  // abort. By model record, and by channel in order for the frames dropped
  // at a full ring.
  uint64_t record_end(size_t index) const { return index < record_ends_.size() ? record_ends_[index] : 0; }
  const std::vector<uint64_t> &drop_ends(int channel) const { return drop_ends_[channel]; }
  // Both floors before the firing sample of each burst start, by channel
  const std::vector<std::array<int, lrx::NUM_ANTENNAS>> &fire_floors(int channel) const {
    return fire_floors_[channel];
  }
  // Squelch closed after the firing sample of each burst start, by channel
  const std::vector<bool> &fire_closed(int channel) const { return fire_closed_[channel]; }
  // The channel was armed before the first sample its latest frame saw open
  bool armed_at_open(int channel) const { return armed_at_open_[channel]; }
  // A calm spell was complete with the squelch closed while a frame was open
  bool calm_in_frame(int channel) const { return calm_in_frame_[channel]; }
  // In samples of the channel since its enable: the latest sample whose
  // symbols opened a frame, and the first sample after the first burst start
  // that is above the ramp threshold after a complete calm spell, -1 for none
  int lock_sample(int channel) const { return lock_sample_[channel]; }
  int rise_sample(int channel) const { return rise_sample_[channel]; }
  // The first sample on which a ramp waited for a header check, and the first
  // on which a ramp met the frame open with an arming from outside the frame
  int wait_sample(int channel) const { return wait_sample_[channel]; }
  int open_sample(int channel) const { return open_sample_[channel]; }
  const std::vector<lrx::Record> &records() const { return backend_->records; }
  const lrx::Counters &counters() const { return backend_->counters; }
  uint64_t input_overruns() const { return frontend_.input_overruns; }

 private:
  static constexpr uint32_t kAntEnableReset = 0x0000FFFFu;

  bool antenna_a_alone_ = false;
  bool without_cancel_ = false;
  lrx::CancelConfig cancel_;
  lrx::Frontend frontend_;
  std::unique_ptr<lrx::Backend> backend_;
  std::vector<lrx::CfSample> samples_;
  std::array<std::vector<std::array<int, lrx::NUM_ANTENNAS>>, lrx::NUM_CHANNELS> fire_floors_;
  std::array<std::vector<bool>, lrx::NUM_CHANNELS> fire_closed_;
  uint16_t enable_ = 0;
  // The detector's view of each channel at its latest sample
  std::array<bool, lrx::NUM_CHANNELS> armed_{};
  std::array<bool, lrx::NUM_CHANNELS> seen_open_{};
  std::array<bool, lrx::NUM_CHANNELS> armed_at_open_{};
  std::array<bool, lrx::NUM_CHANNELS> calm_in_frame_{};
  std::array<int, lrx::NUM_CHANNELS> sample_{};
  std::array<int, lrx::NUM_CHANNELS> calm_{};
  std::array<int, lrx::NUM_CHANNELS> bursts_{};
  std::array<int, lrx::NUM_CHANNELS> lock_sample_{};
  std::array<int, lrx::NUM_CHANNELS> rise_sample_{};
  std::array<int, lrx::NUM_CHANNELS> wait_sample_{};
  std::array<int, lrx::NUM_CHANNELS> open_sample_{};
  std::vector<uint64_t> record_ends_;
  std::array<std::vector<uint64_t>, lrx::NUM_CHANNELS> drop_ends_;
  std::array<bool, lrx::NUM_CHANNELS> open_{};
  std::array<bool, lrx::NUM_CHANNELS> dropping_{};

  void note_rise(int channel, bool frame_open, bool fired) {
    const lrx::BurstObservation &seen = backend_->burst_detect.last;
    const int sample = sample_[channel]++;
    if (!frame_open && backend_->frame_sync.frame_open(channel)) lock_sample_[channel] = sample;
    if (bursts_[channel] > 0 && rise_sample_[channel] < 0 && seen.above_any && calm_[channel] == 16) {
      rise_sample_[channel] = sample;
    }
    if (seen.wait && wait_sample_[channel] < 0) wait_sample_[channel] = sample;
    if (seen.rise_at_open && open_sample_[channel] < 0) open_sample_[channel] = sample;
    bursts_[channel] += fired;
    calm_[channel] = seen.calm;
  }

  // The model has no latency, so a frame closes in the step that takes the
  // sample completing its last symbol or the event that aborts it
  void note_ends(int channel, uint64_t cycle) {
    while (record_ends_.size() < backend_->records.size()) record_ends_.push_back(cycle);
    const bool open = backend_->frame_sync.frame_open(channel);
    if (open_[channel] && !open && dropping_[channel]) {
      drop_ends_[channel].push_back(cycle);
      dropping_[channel] = false;
    }
    open_[channel] = open;
  }
};

uint32_t register_address(const std::string &name) {
  static const std::map<std::string, uint32_t> addresses = {
      {"RAMP_DELTA", LRX_RAMP_DELTA},     {"SQUELCH_OPEN", LRX_SQUELCH_OPEN}, {"SQUELCH_CLOSE", LRX_SQUELCH_CLOSE},
      {"SQUELCH_HANG", LRX_SQUELCH_HANG}, {"BRIDGE_TIME", LRX_BRIDGE_TIME},   {"NOISE_SHIFT", LRX_NOISE_SHIFT},
      {"SYNC_THRESHOLD", LRX_SYNC_THRESHOLD}, {"SEARCH_LENGTH", LRX_SEARCH_LENGTH}, {"ANT_ENABLE", LRX_ANT_ENABLE},
      {"ERASURE_CTRL", LRX_ERASURE_CTRL}, {"CANCEL_STEP", LRX_CANCEL_STEP}};
  auto found = addresses.find(name);
  return found == addresses.end() ? 0 : found->second;
}

// Symbols of a frame with this length field (Interface specification,
// section Padding and frame length)
int frame_symbols(int length) {
  const int coded = length + 6 * ((length + 248) / 249);
  return 20 + (40 + 8 * coded + 2) / 3;
}

class E2eTest {
 public:
  E2eTest(int argc, char **argv, const CaseFile &cases, const std::string &adc_path, const std::string &adc_b_path)
      : bench_(argc, argv, cases.name == "basic" ? "e2e" : "e2e_" + cases.name, watchdog(cases)), apb_(bench_),
        memory_(bench_), host_(bench_, apb_, memory_), case_(cases) {
    bench_.add_agent(&adc_);
    bench_.add_agent(&apb_);
    bench_.add_agent(&memory_);
    if (!adc_.load(adc_path) || adc_.words_total() != case_.adc_words) {
      bench_.abort_run("ADC words of " + adc_path + " missing or not as many as the case says");
    }
    if (!case_.adc_b_sha256.empty() &&
        (adc_b_path.empty() || !adc_.load_b(adc_b_path) || adc_.words_b_total() != case_.adc_words)) {
      bench_.abort_run("antenna B words of " + adc_b_path + " missing or not as many as the case says");
    }
    if (case_.adc_b_sha256.empty() && !adc_b_path.empty() && adc_.load_b(adc_b_path) && adc_.words_b_total()) {
      bench_.abort_run("antenna B words given for a case without them");
    }

    // Random stalls on every channel, now and then up to 4 us
    StallPattern address;
    address.probability = 0.05;
    address.long_fraction = 0.02;
    StallPattern data = address;
    StallPattern response;
    response.probability = 0.1;
    response.long_fraction = 0.05;
    memory_.set_address_stalls(address);
    memory_.set_data_stalls(data);
    memory_.set_response_stalls(response);
    memory_.set_error_rule([this](const AxiBurst &burst) { return error_wanted(burst); });
    for (const CaseEvent &event : case_.events) cancel_case_ |= event.action == "cancel";
    cancel_case_ |= !case_.victims.empty();
    adc_.set_observer([this](uint64_t cycle, const AdcWord &word) {
      model_.push(cycle, word);
      if (case_.reference_antenna_a || case_.reference_frames) reference_.push(cycle, word);
      if (cancel_case_) uncancelled_.push(cycle, word);
    });
    host_.set_free_delay(kFreeDelay);
    host_.set_free_observer([this](int channel, uint16_t index) {
      model_.set_free(channel, index);
      reference_.set_free(channel, index);
      uncancelled_.set_free(channel, index);
    });
    model_.reset(case_);
    reference_.reset(case_);
    uncancelled_.reset(case_);
    if (case_.reset_words.size() + 1 >= size_t(kPhases)) bench_.abort_run("case has more resets than the harness keeps phases");
    for (const auto &entry : case_.registers) {
      if (!register_address(entry.first)) bench_.abort_run("case sets unknown register " + entry.first);
    }
    for (const CaseEvent &event : case_.events) {
      const std::string &action = event.action;
      if (action != "disable" && action != "enable" && action != "retune" && action != "hold" && action != "free" &&
          action != "freeze" && action != "thaw" && action != "antennas" && action != "erasure" && action != "cancel") {
        bench_.abort_run("case has unknown event " + action);
      }
    }
  }

  int run() {
    start();
    phase_ = 1;
    configure();
    for (uint64_t reset_word : case_.reset_words) {
      run_until_word(reset_word);
      finish_phase();
      reset_in_traffic();
      phase_++;
      configure();
    }
    run_until_word(case_.adc_words);
    const uint64_t drain_end = bench_.cycle() + case_.drain_cycles;
    while (bench_.cycle() < drain_end) {
      bench_.step();
      if (bench_.top().o_irq || bench_.cycle() - last_poll_ >= kPollCycles) service();
    }
    finish_phase();

    final_checks();
    return bench_.finish();
  }

 private:
  static uint64_t watchdog(const CaseFile &cases) {
    return cases.adc_words * 100 / 7 + 2 * cases.drain_cycles + 100000;
  }

  uint32_t ring_base(int channel) const { return kRingArea + uint32_t(channel) * kRingStride; }

  bool error_wanted(const AxiBurst &burst) const {
    for (const CaseFrame &frame : case_.frames) {
      if (frame.phase != phase_ || frame.error == "none") continue;
      const uint32_t slot = ring_base(frame.channel) + uint32_t(frame_ring_index(frame) % ring_slots(frame.channel)) * 2048u;
      if (frame.error == "payload" && burst.address == slot + 32) return true;
      if (frame.error == "header" && burst.address == slot && burst.length == 2) return true;
    }
    return false;
  }

  uint32_t ring_slots(int channel) const {
    for (const CaseChannel &c : case_.channels) {
      if (c.number == channel) return 1u << c.ring_log2;
    }
    return 1;
  }

  // Ring index the frame's record gets: its position among the frames of its
  // channel in its phase that take a slot
  int frame_ring_index(const CaseFrame &frame) const {
    int index = 0;
    for (const CaseFrame &other : case_.frames) {
      if (other.id == frame.id) break;
      if (other.phase == frame.phase && other.channel == frame.channel && other.expect != "dropped" &&
          other.expect != "unseen") {
        index++;
      }
    }
    return index;
  }

  // Reset, then release it so that the first cycle after it carries an ADC
  // word and an APB setup cycle
  void release_reset() {
    while (adc_.running() && adc_.cycles_to_next_word() != 0) bench_.step();
    if (!adc_.running()) adc_.start();
    const uint64_t release = bench_.cycle();
    release_cycle_ = release;
    bench_.set_reset(false);
    // Two-antenna cases read ANT_ENABLE, which must be back at antenna A alone,
    // cases that enable erasure decoding read ERASURE_CTRL, and cases with
    // victims read the first victim's CANCEL_CTRL, which must be clear again
    const bool antennas = !case_.adc_b_sha256.empty();
    bool erasure = false;
    for (const auto &entry : case_.registers) erasure |= entry.first == "ERASURE_CTRL";
    uint32_t address = erasure ? LRX_ERASURE_CTRL : antennas ? LRX_ANT_ENABLE : LRX_ID;
    uint32_t expected = erasure ? kErasureCtrlReset : antennas ? 0x0000FFFFu : 0x4C525804u;
    if (!case_.victims.empty()) {
      address = LRX_CANCEL_CTRL(uint32_t(case_.victims.front().channel));
      expected = 0;
    }
    auto first = apb_.submit(false, address);
    bench_.step();
    bench_.check(first->setup_cycle == release && adc_.last_word_cycle() == release,
                 "no APB setup and ADC word in the first cycle after reset");
    while (!first->done) bench_.step();
    bench_.check(!first->aborted && !first->slverr && first->rdata == expected,
                 "register 0x%03X read in the first cycle after reset returned 0x%08X, expected 0x%08X", address,
                 first->rdata, expected);
    origin_word_ = adc_.words_sent() - 1;
    phase_origin_[phase_ + 1] = origin_word_;
    bench_.note("reset released, first word after it is %llu", (unsigned long long)origin_word_);
  }

  void start() {
    bench_.set_reset(true);
    bench_.step(kResetCycles);
    release_reset();
  }

  // The tuner samples its settings in the eight cycles after a word, so a
  // write that must reach the block and the model at the same word lands in
  // the last cycles before the next one
  void write_between_words(uint32_t address, uint32_t value) {
    while (adc_.cycles_to_next_word() != 3) bench_.step();
    apb_.write_ok(address, value);
    bench_.check(adc_.cycles_to_next_word() == 1, "write to 0x%03X not placed between two ADC words", address);
  }

  void configure() {
    for (const auto &entry : case_.registers) {
      apb_.write_ok(register_address(entry.first), entry.second);
      model_.set_register(entry.first, entry.second);
      reference_.set_register(entry.first, entry.second);
      uncancelled_.set_register(entry.first, entry.second);
    }
    ramp_delta_ = apb_.read_ok(LRX_RAMP_DELTA);
    uint32_t enable = 0;
    for (const CaseChannel &channel : case_.channels) {
      host_.setup_ring(channel.number, ring_base(channel.number), channel.ring_log2);
      apb_.write_ok(LRX_PHASE_INC(channel.number), channel.phase_increment);
      model_.set_phase_increment(channel.number, channel.phase_increment);
      reference_.set_phase_increment(channel.number, channel.phase_increment);
      uncancelled_.set_phase_increment(channel.number, channel.phase_increment);
      enable |= 1u << channel.number;
    }
    apb_.write_ok(LRX_IRQ_ENABLE, LRX_IRQ_STATUS_RECORDS_MASK | LRX_IRQ_STATUS_HEADER_ERROR_MASK |
                                      LRX_IRQ_STATUS_BUS_ERROR_MASK | LRX_IRQ_STATUS_INPUT_OVERRUN_MASK);
    host_.enable_dma(true);
    model_.set_dma(true);
    reference_.set_dma(true);
    uncancelled_.set_dma(true);

    // Floors tuned on the model depend on the word a channel starts on,
    // because the tuner's phase starts there, so such a case names that word
    if (case_.enable_word) {
      const uint64_t first_word = origin_word_ + case_.enable_word;
      if (adc_.words_sent() >= first_word) bench_.abort_run("configuration not written before the case's enable word");
      while (adc_.words_sent() < first_word) bench_.step();
    }
    for (const CaseVictim &victim : case_.victims) {
      if (!(victim.phases >> phase_ & 1)) continue;
      const uint32_t value = LRX_CANCEL_CTRL_ENABLE_MASK | uint32_t(victim.source) << LRX_CANCEL_CTRL_SOURCE_SHIFT;
      apb_.write_ok(LRX_CANCEL_CTRL(uint32_t(victim.channel)), value);
      set_cancel_ctrl(victim.channel, value);
    }
    write_between_words(LRX_CHAN_ENABLE, enable);
    model_.set_enable(uint16_t(enable), bench_.cycle());
    reference_.set_enable(uint16_t(enable), bench_.cycle());
    uncancelled_.set_enable(uint16_t(enable), bench_.cycle());
    enable_ = enable;
  }

  void set_cancel_ctrl(int channel, uint32_t value) {
    model_.set_cancel_ctrl(channel, value);
    reference_.set_cancel_ctrl(channel, value);
    uncancelled_.set_cancel_ctrl(channel, value);
  }

  void apply(const CaseEvent &event) {
    bench_.note("event at word %llu: %s channel %d", (unsigned long long)adc_.words_sent(), event.action.c_str(),
                event.channel);
    if (event.action == "freeze") {
      memory_.freeze_responses(true);
      freezes_.push_back({bench_.cycle(), 0});
      return;
    }
    if (event.action == "thaw") {
      memory_.freeze_responses(false);
      if (!freezes_.empty() && freezes_.back().second == 0) freezes_.back().second = bench_.cycle();
      return;
    }
    if (event.action == "hold" || event.action == "free") {
      host_.hold(event.channel, event.action == "hold");
      return;
    }
    if (event.action == "retune") {
      write_between_words(LRX_PHASE_INC(event.channel), event.phase_increment);
      model_.set_phase_increment(event.channel, event.phase_increment);
      reference_.set_phase_increment(event.channel, event.phase_increment);
      uncancelled_.set_phase_increment(event.channel, event.phase_increment);
      return;
    }
    if (event.action == "antennas") {
      write_between_words(LRX_ANT_ENABLE, event.value);
      model_.set_antenna_enable(event.value);
      reference_.set_antenna_enable(event.value);
      uncancelled_.set_antenna_enable(event.value);
      return;
    }
    if (event.action == "erasure") {
      write_between_words(LRX_ERASURE_CTRL, event.value);
      model_.set_register("ERASURE_CTRL", event.value);
      reference_.set_register("ERASURE_CTRL", event.value);
      uncancelled_.set_register("ERASURE_CTRL", event.value);
      return;
    }
    if (event.action == "cancel") {
      write_between_words(LRX_CANCEL_CTRL(uint32_t(event.channel)), event.value);
      set_cancel_ctrl(event.channel, event.value);
      return;
    }
    if (event.action == "enable") enable_ |= 1u << event.channel;
    if (event.action == "disable") enable_ &= ~(1u << event.channel);
    write_between_words(LRX_CHAN_ENABLE, enable_);
    model_.set_enable(uint16_t(enable_), bench_.cycle());
    reference_.set_enable(uint16_t(enable_), bench_.cycle());
    uncancelled_.set_enable(uint16_t(enable_), bench_.cycle());
  }

  void service() {
    if (bench_.top().o_irq) {
      const uint32_t status = apb_.read_ok(LRX_IRQ_STATUS);
      irq_seen_[phase_] |= status;
      irq_services_[phase_]++;
      bench_.check(!(status & LRX_IRQ_STATUS_INPUT_OVERRUN_MASK), "INPUT_OVERRUN set by a paced ADC stream");
      if (status & LRX_IRQ_STATUS_HEADER_ERROR_MASK) {
        const uint32_t latched = apb_.read_ok(LRX_HDR_ERR);
        const uint32_t sequence = apb_.read_ok(LRX_HDR_ERR_SEQ);
        if (latched & LRX_HDR_ERR_VALID_MASK) header_errors_.push_back({latched, sequence});
        apb_.write_ok(LRX_HDR_ERR, LRX_HDR_ERR_VALID_MASK);
        bench_.check(!(apb_.read_ok(LRX_HDR_ERR) & LRX_HDR_ERR_VALID_MASK), "HDR_ERR.VALID not cleared by W1C");
      }
      apb_.write_ok(LRX_IRQ_STATUS, status);
    }
    host_.poll();
    collect_counters();
    last_poll_ = bench_.cycle();
  }

  // The counters clear on read, so every read adds to the phase's totals
  void collect_counters() {
    for (const CaseChannel &channel : case_.channels) {
      const uint64_t cycle = bench_.cycle();
      const Counts counts = read_counters(channel.number);
      Counts &total = totals_[phase_][channel.number];
      for (int n = 0; n < kCounters; n++) {
        if (counts.value[n] && n != 3 && n != 4) {
          bench_.note("channel %d: %s +%u", channel.number, kCounterNames[n], counts.value[n]);
        }
        total.value[n] += counts.value[n];
      }
      if (counts.value[kRingFull]) drop_log_[phase_][channel.number].push_back({cycle, total.value[kRingFull]});
    }
  }

  void run_until_word(uint64_t word) {
    while (adc_.words_sent() < word) {
      while (next_event_ < case_.events.size() && case_.events[next_event_].word <= adc_.words_sent()) {
        apply(case_.events[next_event_++]);
      }
      bench_.step();
      if (bench_.top().o_irq || bench_.cycle() - last_poll_ >= kPollCycles) service();
    }
  }

  Counts read_counters(int channel) {
    Counts counts;
    for (int n = 0; n < kCounters; n++) counts.value[n] = apb_.read_ok(LRX_CNT_BURSTS(channel) + 4u * uint32_t(n));
    return counts;
  }

  // Counters from the frames sent (Interface specification, section Frame
  // accounting)
  void check_counters() {
    for (const CaseChannel &channel : case_.channels) {
      const Counts &counts = totals_[phase_][channel.number];
      Counts expected;
      for (const CaseFrame &frame : case_.frames) {
        if (frame.phase != phase_ || frame.channel != channel.number || frame.expect == "unseen") continue;
        // A frame behind a lead-in is found in the search that the lead-in
        // started, and a restarted frame starts one more burst on its rise
        expected.value[0] += 1 + (frame.expect == "restarted");
        if (frame.expect != "restarted") expected.value[1]++;
        if (frame.expect_delivered) expected.value[2]++;
        if (frame.expect == "dropped") expected.value[kRingFull]++;
        if (frame.expect == "aborted") expected.value[7]++;
        if (frame.failed_mask) expected.value[kFailedCw] += uint32_t(__builtin_popcount(frame.failed_mask));
        if (frame.error != "none") expected.value[kBusError]++;
        expected.value[kErrataCw] += uint32_t(__builtin_popcount(frame.errata_mask));
        expected.value[kConflict] += uint32_t(__builtin_popcount(frame.conflict_mask));
      }
      std::string line;
      for (int n = 0; n < kCounters; n++) {
        line += std::string(" ") + kCounterNames[n] + "=" + std::to_string(counts.value[n]);
        // Header CRC failures and candidate overflows depend on the noise and
        // are only compared with the model. A burst may start more than once
        // before its frame locks, while the squelch is still closed.
        if (n == 3 || n == 4) continue;
        if (n == 0) {
          bench_.check(counts.value[n] >= expected.value[n], "phase %d: %s[%d] is %u, expected at least %u", phase_,
                       kCounterNames[n], channel.number, counts.value[n], expected.value[n]);
          continue;
        }
        bench_.check(counts.value[n] == expected.value[n], "phase %d: %s[%d] is %u, expected %u", phase_,
                     kCounterNames[n], channel.number, counts.value[n], expected.value[n]);
      }
      bench_.note("phase %d channel %d:%s", phase_, channel.number, line.c_str());
    }
  }

  void finish_phase() {
    service();
    check_gaps_in_frames();
    check_rises();
    check_counters();
    check_records();
    compare_with_model(model_, "the model");
    // The same records from antenna A alone
    if (case_.reference_antenna_a) compare_with_model(reference_, "the model of antenna A alone");
    if (case_.reference_frames) compare_frames_with_antenna_a();
    if (cancel_case_) check_cancellation();
  }

  // A frame with a gap must have met the arming hazard in the model: its ramp
  // fired with the squelch still closed, the channel was armed again when the
  // frame opened, and the gap completed a calm spell with the squelch closed.
  // Otherwise the case no longer tests what it was made for.
  void check_gaps_in_frames() {
    for (const CaseFrame &frame : case_.frames) {
      if (frame.phase != phase_ || !frame.gap_symbols) continue;
      const std::vector<bool> &closed = model_.fire_closed(frame.channel);
      bench_.check(closed.size() == 1 && closed[0], "frame %d: %zu burst starts in the model, the case needs one "
                   "with the squelch still closed", frame.id, closed.size());
      bench_.check(model_.armed_at_open(frame.channel), "frame %d: channel %d not armed in the model when the frame "
                   "opened", frame.id, frame.channel);
      bench_.check(model_.calm_in_frame(frame.channel), "frame %d: the gap of %d symbols completes no calm spell "
                   "with the squelch closed in the model", frame.id, frame.gap_symbols);
    }
  }

  // Frames that rise across the ramp threshold near their lock. Among those
  // that end in a complete record in the model, the model must show a ramp
  // that waited for a header check and a ramp that met the first sample with
  // the frame open on an arming from outside the frame, each on kRiseChannels
  // channels or more. Otherwise the case no longer tests the wait.
  void check_rises() {
    int frames = 0, waited = 0, met_open = 0;
    for (const CaseFrame &frame : case_.frames) {
      if (frame.phase != phase_ || !frame.rise) continue;
      frames++;
      const int rise = model_.rise_sample(frame.channel);
      const int lock = model_.lock_sample(frame.channel);
      const int wait = model_.wait_sample(frame.channel);
      const int open = model_.open_sample(frame.channel);
      const lrx::Record *record = model_record(model_, frame);
      bool complete = false;
      if (record) {
        const lrx::RecordHeader header = lrx::parse_record_header(record->bytes);
        complete = (header.status & 3) == 0 && header.payload_bytes == frame.length;
      }
      bench_.note("frame %d: in the model the rise is above the threshold at sample %d, the lock at sample %d, a "
                  "wait at %d and a rise at the open frame at %d (-1 for none), %s",
                  frame.id, rise, lock, wait, open, complete ? "complete record" : "no complete record");
      bench_.check(rise >= 0, "frame %d: no rise above the ramp threshold after a calm spell in the model",
                   frame.id);
      if (!complete) continue;
      waited += wait >= 0;
      met_open += open >= 0;
    }
    if (!frames) return;
    bench_.check(waited >= kRiseChannels, "phase %d: a ramp waited for a header check on %d channels of complete "
                 "frames in the model, the case needs %d", phase_, waited, kRiseChannels);
    bench_.check(met_open >= kRiseChannels, "phase %d: a ramp met the open frame on an arming from outside it on %d "
                 "channels of complete frames in the model, the case needs %d", phase_, met_open, kRiseChannels);
  }

  // Record of the frame among the records of a model, or none
  static const lrx::Record *model_record(const ChainModel &chain, const CaseFrame &frame) {
    for (const lrx::Record &record : chain.records()) {
      if (record.channel != frame.channel || record.bytes.size() < size_t(Host::kHeaderBytes)) continue;
      const lrx::RecordHeader header = lrx::parse_record_header(record.bytes);
      if (header.length == frame.length && header.frame_type == frame.frame_type &&
          header.frame_sequence == frame.sequence) {
        return &record;
      }
    }
    return nullptr;
  }

  const Record *block_record(const CaseFrame &frame) const {
    for (const Record &record : host_.records(frame.channel)) {
      if (record.length == frame.length && record.frame_type == frame.frame_type &&
          record.frame_sequence == frame.sequence) {
        return &record;
      }
    }
    return nullptr;
  }

  // A frame on a channel that is not yet a victim must give the record of the
  // model without cancellation, byte for byte. A cancelled frame marked as
  // needing the canceller must fail in that model: no record, a failed
  // codeword or a payload that is not the one sent. The same frame's time
  // stamp with cancellation off, where that model has a record of it, lies in
  // the same output period or next to it.
  void check_cancellation() {
    int cancelled = 0, referenced = 0, needed = 0, failing = 0, uncancelled = 0, stamps = 0;
    for (const CaseFrame &frame : case_.frames) {
      if (frame.phase != phase_ || frame.cancel.empty()) continue;
      const Record *found = block_record(frame);
      const lrx::Record *without = model_record(uncancelled_, frame);
      if (frame.cancel == "uncancelled") {
        if (!found || !without) {
          bench_.error("frame %d: %s has no record of the frame received before the channel became a victim",
                       frame.id, found ? "the model without cancellation" : "the block");
          continue;
        }
        std::vector<uint8_t> bytes(found->header.begin(), found->header.end());
        bytes.insert(bytes.end(), found->payload.begin(), found->payload.end());
        bench_.check(bytes == without->bytes && !(found->status & 0x40),
                     "frame %d differs from the record of the model without cancellation (%s)", frame.id,
                     found->describe().c_str());
        uncancelled++;
        continue;
      }
      if (found) {
        cancelled++;
        referenced += found->status >> 6 & 1;
      }
      if (without) {
        const lrx::RecordHeader header = lrx::parse_record_header(without->bytes);
        const std::vector<uint8_t> payload(without->bytes.begin() + Host::kHeaderBytes, without->bytes.end());
        const bool intact = header.failed_codewords == 0 && payload == frame.payload;
        failing += !intact;
        if (frame.needs_cancel) {
          bench_.check(!intact, "frame %d: the model without cancellation receives it intact, so the case no "
                       "longer needs the canceller", frame.id);
        }
        if (found) {
          const int64_t difference = int64_t(found->time_stamp - header.time_stamp);
          bench_.check(std::llabs(difference) <= int64_t(std::ceil(kPeriodCycles)),
                       "frame %d: time stamp %lld cycles from the one without cancellation", frame.id,
                       (long long)difference);
          stamps++;
          bench_.note("frame %d: time stamp %lld cycles from the one without cancellation", frame.id,
                      (long long)difference);
        }
      } else {
        failing++;
      }
      needed += frame.needs_cancel;
    }
    bench_.note("phase %d cancellation: %d victim frames received with cancellation on, %d with status bit 6, "
                "%d of them fail without it (%d must), %d time stamps compared with cancellation off, %d frames "
                "before a victim's enable equal to the model without cancellation",
                phase_, cancelled, referenced, failing, needed, stamps, uncancelled);

    const uint32_t saturated = apb_.read_ok(LRX_CANCEL_STATUS);
    bench_.check(saturated == model_.cancel_saturated(), "phase %d: CANCEL_STATUS 0x%04X, the model 0x%04X", phase_,
                 saturated, model_.cancel_saturated());
  }

  bool header_error_slot(int channel, int ring_index) const {
    for (const CaseFrame &frame : case_.frames) {
      if (frame.phase == phase_ && frame.error == "header" && frame.channel == channel &&
          frame_ring_index(frame) == ring_index) {
        return true;
      }
    }
    return false;
  }

  static bool same_fields(const Record &record, const std::vector<uint8_t> &bytes) {
    for (int offset = 8; offset < 13; offset++) {
      if (record.header[offset] != bytes[offset]) return false;
    }
    return true;
  }

  // Every record and counter against the bit-true model. Records are paired
  // by their header, so a record that one side lacks is reported as missing
  // and not as differences in the records after it. The model knows nothing
  // of the memory's error responses: it has a record where a header write
  // failed, and no data error bit.
  void compare_with_model(const ChainModel &chain, const char *label) {
    const lrx::Counters &model = chain.counters();
    const std::array<uint64_t, lrx::NUM_CHANNELS> *model_counts[kCounters] = {
        &model.bursts,  &model.locks,   &model.records, &model.crc_fail,  &model.cand_overflow,
        &model.ring_full, &model.overrun, &model.aborted, &model.failed_cw, &model.bus_error,
        &model.errata_cw, &model.conflict};
    for (const CaseChannel &channel : case_.channels) {
      for (int n = 0; n < kCounters; n++) {
        if (n == kBusError) continue;
        const uint64_t expected = (*model_counts[n])[channel.number];
        const uint32_t value = totals_[phase_][channel.number].value[n];
        bench_.check(value == expected, "phase %d: %s[%d] is %u, %s counts %llu", phase_, kCounterNames[n],
                     channel.number, value, label, (unsigned long long)expected);
      }
    }
    bench_.check(chain.input_overruns() == 0, "%s dropped %llu ADC words", label,
                 (unsigned long long)chain.input_overruns());

    int compared = 0;
    for (const CaseChannel &channel : case_.channels) {
      std::vector<const lrx::Record *> expected;
      for (const lrx::Record &record : chain.records()) {
        if (record.channel == channel.number && !header_error_slot(record.channel, record.ring_index)) {
          if (record.bytes.size() < size_t(Host::kHeaderBytes)) {
            bench_.error("channel %d: a record of the model has no header", channel.number);
            continue;
          }
          expected.push_back(&record);
        }
      }
      const std::vector<Record> &found = host_.records(channel.number);
      std::vector<bool> taken(expected.size(), false);
      for (size_t n = 0; n < found.size(); n++) {
        const Record &record = found[n];
        // The same time stamp and header fields first, then the same fields
        int pick = -1;
        for (int pass = 0; pass < 2 && pick < 0; pass++) {
          for (size_t m = 0; m < expected.size() && pick < 0; m++) {
            if (taken[m] || !same_fields(record, expected[m]->bytes)) continue;
            if (pass == 0 && std::memcmp(record.header.data(), expected[m]->bytes.data(), 8) != 0) continue;
            pick = int(m);
          }
        }
        if (pick < 0) {
          bench_.error("channel %d: record at ring index %u is not in %s (%s)", channel.number,
                       record.ring_index, label, record.describe().c_str());
          continue;
        }
        taken[size_t(pick)] = true;
        const lrx::Record &reference = *expected[size_t(pick)];
        bench_.check(int(record.ring_index) == reference.ring_index, "channel %d record %zu: ring index %u, %s %d",
                     channel.number, n, record.ring_index, label, reference.ring_index);
        std::string differences;
        for (int offset = 0; offset < Host::kHeaderBytes; offset++) {
          uint8_t mask = 0xFF;
          if (offset == 13 && record.data_error()) mask = 0xFB;
          if ((record.header[offset] & mask) == (reference.bytes[offset] & mask)) continue;
          const std::string name = header_field(offset);
          if (differences.find(name) == std::string::npos) differences += " " + name;
        }
        if (!record.data_error()) {
          const size_t payload = reference.bytes.size() - Host::kHeaderBytes;
          bool same = record.payload.size() == payload;
          for (size_t k = 0; same && k < payload; k++) same = record.payload[k] == reference.bytes[Host::kHeaderBytes + k];
          if (!same) differences += " payload";
        }
        if (!differences.empty()) {
          std::string model_header;
          for (int offset = 0; offset < Host::kHeaderBytes; offset++) {
            char byte[4];
            std::snprintf(byte, sizeof byte, "%02x", reference.bytes[offset]);
            model_header += byte;
          }
          bench_.error("channel %d record %zu differs from %s in:%s (%s; model header %s)", channel.number, n, label,
                       differences.c_str(), record.describe().c_str(), model_header.c_str());
        }
        compared++;
      }
      for (size_t m = 0; m < expected.size(); m++) {
        if (taken[m]) continue;
        const lrx::RecordHeader header = lrx::parse_record_header(expected[m]->bytes);
        bench_.error("channel %d: the record of %s at ring index %d (length %d type %d sequence %d status %d) "
                     "was not delivered",
                     channel.number, label, expected[m]->ring_index, header.length, header.frame_type,
                     header.frame_sequence, header.status);
      }
    }
    bench_.note("phase %d: %d records compared with %s", phase_, compared, label);
  }

  // Frames on which B is left out must give the record of antenna A alone,
  // apart from B's power, B's take-part bit and the shifted antenna, which
  // names the noisier antenna even when the cap leaves it out
  void compare_frames_with_antenna_a() {
    for (const CaseFrame &frame : case_.frames) {
      if (frame.phase != phase_ || !frame.like_antenna_a) continue;
      const Record *found = nullptr;
      for (const Record &record : host_.records(frame.channel)) {
        if (record.length == frame.length && record.frame_type == frame.frame_type &&
            record.frame_sequence == frame.sequence) {
          found = &record;
        }
      }
      const lrx::Record *expected = nullptr;
      for (const lrx::Record &record : reference_.records()) {
        const lrx::RecordHeader header = lrx::parse_record_header(record.bytes);
        if (record.channel == frame.channel && header.length == frame.length &&
            header.frame_type == frame.frame_type && header.frame_sequence == frame.sequence) {
          expected = &record;
        }
      }
      if (!found || !expected) {
        bench_.error("frame %d: %s has no record to compare with antenna A alone", frame.id,
                     found ? "the model of antenna A alone" : "the block");
        continue;
      }
      std::string differences;
      for (int offset = 0; offset < Host::kHeaderBytes; offset++) {
        uint8_t mask = 0xFF;
        if (offset == 10) mask = 0x7F;
        if (offset == 12) mask = 0xDF;
        if (offset == 26 || offset == 27) mask = 0;
        if ((found->header[offset] & mask) == (expected->bytes[offset] & mask)) continue;
        const std::string name = header_field(offset);
        if (differences.find(name) == std::string::npos) differences += " " + name;
      }
      const std::vector<uint8_t> payload(expected->bytes.begin() + Host::kHeaderBytes, expected->bytes.end());
      if (found->payload != payload) differences += " payload";
      bench_.check(differences.empty(), "frame %d differs from the record of antenna A alone in:%s (%s)", frame.id,
                   differences.c_str(), found->describe().c_str());
    }
  }

  void reset_in_traffic() {
    // A reset shorter than the word spacing is placed so that the word after
    // it comes in the first cycle after the release, and it lasts exactly as
    // long as the case says
    if (case_.reset_cycles < AdcSource::kMinSpacing) {
      while (adc_.cycles_to_next_word() != case_.reset_cycles) bench_.step();
    }
    bench_.note("reset for %d cycles with %d bursts outstanding", case_.reset_cycles, memory_.outstanding());
    const uint64_t asserted = bench_.cycle();
    bench_.set_reset(true);
    bench_.step(uint64_t(case_.reset_cycles));
    model_.reset(case_);
    reference_.reset(case_);
    uncancelled_.reset(case_);
    host_.block_reset();
    host_.forget_records();
    release_reset();
    if (case_.reset_cycles < AdcSource::kMinSpacing) {
      bench_.check(release_cycle_ - asserted == uint64_t(case_.reset_cycles), "reset held for %llu cycles, the "
                   "case needs %d", (unsigned long long)(release_cycle_ - asserted), case_.reset_cycles);
    }
    bench_.check(apb_.read_ok(LRX_DMA_STATUS) == 1, "DMA_STATUS.IDLE clear after reset");
    for (const CaseChannel &channel : case_.channels) {
      const Counts counts = read_counters(channel.number);
      for (int n = 0; n < kCounters; n++) {
        bench_.check(counts.value[n] == 0, "%s[%d] is %u after reset", kCounterNames[n], channel.number,
                     counts.value[n]);
      }
      bench_.check(apb_.read_ok(LRX_RING_ALLOC(channel.number)) == 0 && apb_.read_ok(LRX_RING_DONE(channel.number)) == 0,
                   "ring %d indices not zero after reset", channel.number);
    }
  }

  uint64_t phase_origin(const CaseFrame &frame) const { return phase_origin_[frame.phase]; }

  // Cycle in which the matched filter emits the last support sample of the
  // sent frame's last symbol, for the first channel of a period
  uint64_t sent_end(const CaseFrame &frame) const {
    const uint64_t origin = phase_origin(frame);
    const double last_symbol = frame.sync_word - double(origin) +
                               double((frame_symbols(frame.length) - 20) * kSamplesPerSymbol * kWordsPerPeriod);
    // A victim's samples reach the matched filter CANCEL_DELAY periods late
    const double delay = frame.cancel == "cancelled" ? kCancelDelay : 0;
    const double period =
        std::ceil((last_symbol + kLastSampleOffset * kWordsPerPeriod + kMatchedFilterWord) / kWordsPerPeriod) + delay;
    return adc_.word_cycle(origin + uint64_t(period) * kWordsPerPeriod) + kMatchedFilterCycles;
  }

  // Whole samples from the sent frame's last symbol to the received one
  int end_shift(const CaseFrame &frame, uint64_t end) const {
    return int(std::floor((double(end) - double(sent_end(frame))) / kPeriodCycles + 0.5));
  }

  // End of the frame of this record as the model received it, 0 when the
  // model has no such record
  uint64_t received_end(const Record &record) const {
    const std::vector<lrx::Record> &expected = model_.records();
    for (int pass = 0; pass < 2; pass++) {
      for (size_t n = 0; n < expected.size(); n++) {
        const lrx::Record &reference = expected[n];
        if (reference.channel != int(record.channel) || reference.bytes.size() < size_t(Host::kHeaderBytes) ||
            !same_fields(record, reference.bytes)) {
          continue;
        }
        if (pass == 0 && std::memcmp(record.header.data(), reference.bytes.data(), 8) != 0) continue;
        return model_.record_end(n);
      }
    }
    return 0;
  }

  // Latest cycle by which a frame that ended at this cycle must have ended
  // in a record or a counted drop
  uint64_t frame_deadline(uint64_t end) const {
    uint64_t deadline = end + kAccountingBound + kStallTimes * uint64_t(StallPattern{}.long_max);
    // Responses withheld by the case move the bound by as long
    for (const auto &freeze : freezes_) {
      if (freeze.first < deadline) deadline += (freeze.second ? freeze.second : bench_.cycle()) - freeze.first;
    }
    return deadline;
  }

  // Weights and powers (Interface specification, sections Antennas and
  // Record layout)
  void check_antennas(const CaseFrame &frame, const Record &record, const std::string &what) {
    const char *names[] = {"A", "B"};
    bench_.check(record.antennas != 0, "%s: no antenna takes part", what.c_str());
    if (frame.mask) {
      bench_.check(record.antennas == frame.mask, "%s: antennas 0x%X take part, expected 0x%X", what.c_str(),
                   record.antennas, frame.mask);
    }
    if (record.antennas != 3) {
      bench_.check(record.weight_shift == 0, "%s: weight shift %u with one antenna", what.c_str(),
                   record.weight_shift);
    }
    if (frame.shifted >= 0) {
      bench_.check(record.shifted == frame.shifted && record.weight_shift >= frame.shift_low &&
                       record.weight_shift <= frame.shift_high,
                   "%s: shift %u on %s, the floors give %d to %d on %s", what.c_str(), record.weight_shift,
                   names[record.shifted], frame.shift_low, frame.shift_high, names[frame.shifted]);
      bench_.note("frame %d: antennas %u, shift %u on %s, powers %u and %u", frame.id, record.antennas,
                  record.weight_shift, names[record.shifted], record.power[0], record.power[1]);
    }
    // The case was built for these floors, so a model that puts them elsewhere
    // no longer tests the edge the case was made for
    if (frame.has_floor_difference) {
      const auto &fires = model_.fire_floors(frame.channel);
      bench_.check(fires.size() == 1 && fires[0][1] - fires[0][0] == frame.floor_difference,
                   "%s: %zu burst starts in the model, floors %d and %d, the case needs one with B %d above A",
                   what.c_str(), fires.size(), fires.empty() ? 0 : fires[0][0], fires.empty() ? 0 : fires[0][1],
                   frame.floor_difference);
    }
    for (int antenna = 0; antenna < 2; antenna++) {
      if (frame.power_zero[antenna]) {
        bench_.check(record.power[antenna] == 0, "%s: power %s is %u for a disabled antenna", what.c_str(),
                     names[antenna], record.power[antenna]);
      } else if (record.antennas >> antenna & 1) {
        bench_.check(record.power[antenna] > ramp_delta_, "%s: power %s %u not above the ramp threshold 0x%X",
                     what.c_str(), names[antenna], record.power[antenna], ramp_delta_);
      }
    }
    if (frame.has_power_difference) {
      const int difference = int(record.power[0]) - int(record.power[1]);
      bench_.check(std::abs(difference - frame.power_difference) <= kPowerTolerance,
                   "%s: power A less power B is %d, the antennas' gains give %d", what.c_str(), difference,
                   frame.power_difference);
      bench_.note("frame %d: powers %u and %u, A less B %d against %d from the gains", frame.id, record.power[0],
                  record.power[1], difference, frame.power_difference);
    }
  }

  void check_frame(const CaseFrame &frame, const Record &record) {
    const std::string what = "frame " + std::to_string(frame.id) + " (" + record.describe() + ")";
    const bool aborted = frame.expect == "aborted";
    const bool garbled = frame.expect == "garbled";
    bench_.check(record.channel_field == frame.channel && record.channel_spare == 0, "%s: channel field",
                 what.c_str());
    bench_.check(record.length == frame.length && record.frame_type == frame.frame_type &&
                     record.frame_sequence == frame.sequence,
                 "%s: header fields, sent length %d type %d sequence %d", what.c_str(), frame.length,
                 frame.frame_type, frame.sequence);
    bench_.check(record.close_status() == (aborted ? 1 : 0), "%s: closed with status %d, expected %d", what.c_str(),
                 record.close_status(), aborted ? 1 : 0);
    bench_.check(record.data_error() == (frame.error == "payload"), "%s: status bit 2, expected %d", what.c_str(),
                 int(frame.error == "payload"));
    bench_.check(!(record.status & 0x80), "%s: reserved bit 7", what.c_str());
    // Status bit 6 only on a victim whose source burst is established
    // (Interface specification, section Record layout)
    const bool referenced = frame.cancel == "cancelled";
    bench_.check(bool(record.status & 0x40) == referenced, "%s: status bit 6 is %d, expected %d", what.c_str(),
                 int(bool(record.status & 0x40)), int(referenced));
    bench_.check(bool(record.status & 0x10) == (frame.errata_mask != 0) &&
                     bool(record.status & 0x20) == (frame.conflict_mask != 0),
                 "%s: errata and conflict bits, expected %d and %d", what.c_str(), int(frame.errata_mask != 0),
                 int(frame.conflict_mask != 0));
    check_antennas(frame, record, what);
    const uint64_t end = received_end(record);
    const uint64_t deadline = frame_deadline(end);
    bench_.check(end != 0, "%s: no record of the model gives the frame's end", what.c_str());
    if (end != 0) {
      bench_.check(record.answered_cycle != 0 && record.answered_cycle <= deadline,
                   "%s: header answered at cycle %llu, after the accounting bound %llu", what.c_str(),
                   (unsigned long long)record.answered_cycle, (unsigned long long)deadline);
    }
    // The case was built to move the last symbol, so a model that keeps it in
    // place no longer tests the bound the case was made for
    if (end != 0 && frame.late_samples) {
      bench_.check(end_shift(frame, end) >= frame.late_samples,
                   "%s: last symbol received %d samples after the sent one, the case needs %d or more",
                   what.c_str(), end_shift(frame, end), frame.late_samples);
    }

    if (aborted) {
      // Only whole codewords drained before the close are written
      const size_t written = record.payload_bytes;
      bool prefix = written < size_t(frame.length) && written % 249 == 0 && record.payload.size() == written;
      for (size_t n = 0; prefix && n < written; n++) prefix = record.payload[n] == frame.payload[n];
      bench_.check(prefix, "%s: an aborted record must hold only whole sent codewords", what.c_str());
      bench_.check(record.failed_codewords == 0 && !record.failed_codeword(),
                   "%s: failed codewords flagged in an aborted record with no failed codeword written", what.c_str());
    } else {
      bench_.check(record.failed_codeword() == (frame.failed_mask != 0) && record.failed_codewords == frame.failed_mask,
                   "%s: failed codewords, expected 0x%X", what.c_str(), frame.failed_mask);
      bench_.check(record.payload_bytes == frame.length, "%s: payload bytes", what.c_str());
      const int codewords = (frame.length + 248) / 249;
      const int good = codewords - __builtin_popcount(frame.failed_mask);
      const int errata = __builtin_popcount(frame.errata_mask);
      bench_.check(record.corrected_bytes <= 3 * good + 2 * errata,
                   "%s: %u corrected bytes in %d decodable codewords, %d of them by the errata decode", what.c_str(),
                   record.corrected_bytes, good, errata);
      if (frame.corrected >= 0) {
        bench_.check(record.corrected_bytes == uint32_t(frame.corrected),
                     "%s: %u corrected bytes, the reference decoder changes %d", what.c_str(), record.corrected_bytes,
                     frame.corrected);
      }
    }

    if (!record.data_error() && frame.expect == "faded") {
      // The codewords the fade spares must hold the sent data
      for (int codeword = 0; codeword * 249 < frame.length; codeword++) {
        if (frame.failed_mask >> codeword & 1) continue;
        const size_t first = size_t(codeword) * 249;
        const size_t last = std::min(size_t(frame.length), first + 249);
        const bool same = record.payload.size() >= last &&
                          std::equal(frame.payload.begin() + first, frame.payload.begin() + last,
                                     record.payload.begin() + first);
        bench_.check(same, "%s: codeword %d before the fade differs from the sent data", what.c_str(), codeword);
      }
    } else if (!record.data_error() && garbled) {
      bench_.check(record.payload != frame.payload, "%s: payload received after the retune delivered as the sent data",
                   what.c_str());
    } else if (!record.data_error() && !aborted) {
      const std::vector<uint8_t> &expected = frame.failed_mask ? frame.received : frame.payload;
      int wrong = 0;
      for (size_t n = 0; n < expected.size() && n < record.payload.size(); n++) wrong += record.payload[n] != expected[n];
      bench_.check(record.payload.size() == expected.size() && wrong == 0, "%s: %d payload bytes differ from %s",
                   what.c_str(), wrong, frame.failed_mask ? "the received codeword" : "the sent payload");
      if (frame.failed_mask) {
        bench_.check(record.payload != frame.payload, "%s: failed codeword delivered as the sent data", what.c_str());
      }
    }

    const double hertz = record.frequency * kSymbolRate / 65536.0;
    bench_.check(std::fabs(hertz - frame.offset_hz) <= kFrequencyTolerance,
                 "%s: frequency %.1f Hz, sent with %.1f Hz", what.c_str(), hertz, frame.offset_hz);

    // Time stamp: the station time is the cycle count plus a base, sampled
    // once per output period. The period of the last sync symbol's centre
    // at the matched filter output is known to a sample, the sampling point
    // inside a period is not, so the window is one period either side.
    const uint64_t origin = phase_origin(frame);
    const double relative = frame.sync_word - double(origin);
    const int64_t period = std::llround((relative + kMatchedFilterWord) / kWordsPerPeriod);
    const uint64_t low = adc_.word_cycle(origin + uint64_t(std::max<int64_t>(0, period - 1) * kWordsPerPeriod));
    const uint64_t high = adc_.word_cycle(origin + uint64_t((period + 2) * kWordsPerPeriod));
    const uint64_t stamp = record.time_stamp - Bench::kStationTimeBase;
    bench_.check(stamp >= low && stamp <= high, "%s: time stamp at cycle %llu, expected within %llu..%llu", what.c_str(),
                 (unsigned long long)stamp, (unsigned long long)low, (unsigned long long)high);
    const int64_t slack = int64_t(deadline) - int64_t(record.answered_cycle);
    bench_.note("frame %d: record answered at cycle %llu, %lld cycles inside the accounting bound, last symbol "
                "%d samples after the sent one, frequency error %.1f Hz, time stamp %lld cycles after the sync word",
                frame.id, (unsigned long long)record.answered_cycle, (long long)slack, end_shift(frame, end),
                hertz - frame.offset_hz,
                (long long)(int64_t(stamp) - int64_t(adc_.word_cycle(uint64_t(frame.sync_word)))));
  }

  // A record belongs to the sent frame with its header fields. Among several
  // such frames, one whose payload the record holds comes first, then the
  // earliest on the air.
  static bool holds_content(const CaseFrame &frame, const Record &record) {
    const std::vector<uint8_t> &expected = frame.failed_mask ? frame.received : frame.payload;
    if (record.payload.size() > expected.size()) return false;
    return std::equal(record.payload.begin(), record.payload.end(), expected.begin());
  }

  void check_records() {
    const std::vector<Record> records = host_.all_records();
    std::map<int, std::vector<const Record *>> by_channel;
    for (const Record &record : records) by_channel[record.channel].push_back(&record);

    for (const CaseChannel &channel : case_.channels) {
      std::vector<const CaseFrame *> sent;
      for (const CaseFrame &frame : case_.frames) {
        if (frame.phase == phase_ && frame.channel == channel.number && frame.error != "header") sent.push_back(&frame);
      }
      std::sort(sent.begin(), sent.end(),
                [](const CaseFrame *a, const CaseFrame *b) { return a->start_word < b->start_word; });
      std::vector<const Record *> paired(sent.size(), nullptr);
      int last_paired = -1;
      const CaseFrame *last_frame = nullptr;
      for (const Record *record : by_channel[channel.number]) {
        int pick = -1;
        for (int pass = 0; pass < 2 && pick < 0; pass++) {
          for (size_t n = 0; n < sent.size() && pick < 0; n++) {
            const CaseFrame &frame = *sent[n];
            if (paired[n] || record->length != frame.length || record->frame_type != frame.frame_type ||
                record->frame_sequence != frame.sequence) {
              continue;
            }
            if (pass == 0 && !holds_content(frame, *record)) continue;
            pick = int(n);
          }
        }
        if (pick < 0) {
          bool again = false;
          for (size_t n = 0; n < sent.size(); n++) {
            again |= paired[n] && record->length == sent[n]->length && record->frame_type == sent[n]->frame_type &&
                     record->frame_sequence == sent[n]->sequence;
          }
          bench_.error("phase %d channel %d: record at ring index %u %s (%s)", phase_, channel.number,
                       record->ring_index, again ? "duplicates a frame already delivered" : "matches no sent frame",
                       record->describe().c_str());
          continue;
        }
        paired[size_t(pick)] = record;
        const CaseFrame &frame = *sent[size_t(pick)];
        if (pick < last_paired) {
          bench_.error("phase %d channel %d: frame %d (ring index %u) was sent before frame %d, which has an earlier "
                       "record",
                       phase_, channel.number, frame.id, record->ring_index, last_frame->id);
        }
        last_paired = pick;
        last_frame = &frame;
        if (!frame.expect_delivered) {
          bench_.error("frame %d: expected %s, but delivered at ring index %u (%s)", frame.id, frame.expect.c_str(),
                       record->ring_index, record->describe().c_str());
          continue;
        }
        check_frame(frame, *record);
      }

      int drops = 0;
      for (size_t n = 0; n < sent.size(); n++) {
        const CaseFrame &frame = *sent[n];
        if (frame.expect == "dropped") check_drop(frame, ++drops);
        if (paired[n] || !frame.expect_delivered) continue;
        bench_.error("phase %d channel %d: frame %d (length %d type %d sequence %d, sent from word %llu) is lost, "
                     "no record holds it",
                     phase_, channel.number, frame.id, frame.length, frame.frame_type, frame.sequence,
                     (unsigned long long)frame.start_word);
      }
    }

    // Header errors: the slot is answered but holds no record
    size_t header_frames = 0;
    for (const CaseFrame &frame : case_.frames) {
      if (frame.phase != phase_ || frame.error != "header") continue;
      header_frames++;
      bool seen = false;
      for (const FailedSlot &slot : host_.failed_slots()) {
        seen |= slot.channel == frame.channel && slot.ring_index == frame_ring_index(frame);
      }
      bench_.check(seen, "frame %d: header write error not seen as a failed slot", frame.id);
      bool latched = false;
      for (const auto &error : header_errors_) {
        const uint32_t channel = (error.first & LRX_HDR_ERR_CHANNEL_MASK) >> LRX_HDR_ERR_CHANNEL_SHIFT;
        const uint32_t index = (error.first & LRX_HDR_ERR_INDEX_MASK) >> LRX_HDR_ERR_INDEX_SHIFT;
        latched |= int(channel) == frame.channel && int(index) == frame_ring_index(frame) &&
                   error.second == uint32_t(frame_ring_index(frame) + 1);
      }
      bench_.check(latched, "frame %d: HDR_ERR and HDR_ERR_SEQ did not latch channel %d index %d sequence %d",
                   frame.id, frame.channel, frame_ring_index(frame), frame_ring_index(frame) + 1);
      bench_.check(irq_seen_[phase_] & LRX_IRQ_STATUS_HEADER_ERROR_MASK, "IRQ_STATUS.HEADER_ERROR never seen");
    }
    bench_.check(host_.failed_slots().size() == header_frames, "phase %d: %zu failed slots, expected %zu", phase_,
                 host_.failed_slots().size(), header_frames);
    bool delivered = false;
    for (const CaseFrame &frame : case_.frames) delivered |= frame.phase == phase_ && frame.expect_delivered;
    bench_.check(bool(irq_seen_[phase_] & LRX_IRQ_STATUS_RECORDS_MASK) == delivered,
                 "phase %d: IRQ_STATUS.RECORDS seen %d, expected %d", phase_,
                 int(bool(irq_seen_[phase_] & LRX_IRQ_STATUS_RECORDS_MASK)), int(delivered));
    bool bus_errors = false;
    for (const CaseFrame &frame : case_.frames) bus_errors |= frame.phase == phase_ && frame.error != "none";
    bench_.check(bool(irq_seen_[phase_] & LRX_IRQ_STATUS_BUS_ERROR_MASK) == bus_errors,
                 "phase %d: IRQ_STATUS.BUS_ERROR seen %d, expected %d", phase_,
                 int(bool(irq_seen_[phase_] & LRX_IRQ_STATUS_BUS_ERROR_MASK)), int(bus_errors));
    bench_.note("phase %d: %zu records, %zu failed slots, %d interrupt services", phase_, records.size(),
                host_.failed_slots().size(), irq_services_[phase_]);
  }

  // The count-th drop of a channel must show in a CNT_RING_FULL read no later
  // than one poll after the deadline of the model's count-th dropped frame
  void check_drop(const CaseFrame &frame, int count) {
    uint64_t seen = 0;
    for (const auto &entry : drop_log_[phase_][frame.channel]) {
      if (entry.second >= uint32_t(count)) {
        seen = entry.first;
        break;
      }
    }
    const std::vector<uint64_t> &ends = model_.drop_ends(frame.channel);
    if (size_t(count) > ends.size()) {
      bench_.error("frame %d: the model ends no dropped frame %d on channel %d", frame.id, count, frame.channel);
      return;
    }
    const uint64_t bound = frame_deadline(ends[size_t(count) - 1]) + kPollCycles;
    bench_.check(seen != 0 && seen <= bound, "frame %d: ring-full drop counted at cycle %llu, bound %llu", frame.id,
                 (unsigned long long)seen, (unsigned long long)bound);
  }

  void final_checks() {
    bench_.check(apb_.read_ok(LRX_DMA_STATUS) == 1, "DMA_STATUS.IDLE clear at the end");
    for (const CaseChannel &channel : case_.channels) {
      const uint32_t alloc = apb_.read_ok(LRX_RING_ALLOC(channel.number));
      const uint32_t done = apb_.read_ok(LRX_RING_DONE(channel.number));
      bench_.check(alloc == done, "ring %d: RING_ALLOC %u and RING_DONE %u differ at the end", channel.number, alloc,
                   done);
    }
    bench_.note("AXI: %llu bursts, %llu beats, %llu error responses, at most %d outstanding, longest wait %llu",
                (unsigned long long)memory_.bursts(), (unsigned long long)memory_.beats(),
                (unsigned long long)memory_.error_responses(), memory_.max_outstanding(),
                (unsigned long long)memory_.max_response_wait());
  }

  static constexpr int kRingFull = 5;
  static constexpr int kRiseChannels = 2;
  // Phases are counted from 1, and every reset starts the next one
  static constexpr int kPhases = 5;

  Bench bench_;
  AdcSource adc_;
  ApbDriver apb_;
  AxiMemory memory_;
  Host host_;
  const CaseFile &case_;
  ChainModel model_;
  ChainModel reference_{true};
  // The same words with CANCEL_CTRL at its reset value, for a case with victims
  ChainModel uncancelled_{false, true};
  bool cancel_case_ = false;
  uint32_t ramp_delta_ = 0;
  uint32_t enable_ = 0;
  size_t next_event_ = 0;
  int phase_ = 0;
  uint64_t origin_word_ = 0;
  uint64_t phase_origin_[kPhases] = {};
  uint64_t last_poll_ = 0;
  uint64_t release_cycle_ = 0;
  uint32_t irq_seen_[kPhases] = {};
  int irq_services_[kPhases] = {};
  std::vector<std::pair<uint32_t, uint32_t>> header_errors_;
  std::map<int, Counts> totals_[kPhases];
  std::map<int, std::vector<std::pair<uint64_t, uint32_t>>> drop_log_[kPhases];
  std::vector<std::pair<uint64_t, uint64_t>> freezes_;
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
  if (!problem.empty() || adc_path.empty()) {
    std::printf("FAIL: %s\n", problem.empty() ? "no +adc+<file>" : problem.c_str());
    return 1;
  }
  E2eTest test(argc, argv, cases, adc_path, adc_b_path);
  return test.run();
}
