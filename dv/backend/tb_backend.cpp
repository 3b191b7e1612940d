// Back-end testbench from the channel-filter boundary to the host rings

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lrx_backend_wrap.h"
#include "backend_bench.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "../model/lrx_model.h"

using namespace backend;

namespace {

constexpr int kResetCycles = 16;
constexpr int kStartDelay = 64;
constexpr int kQuietCycles = 2000;
constexpr uint64_t kDrainLimit = 4000000;
constexpr int kMaxErrors = 40;
constexpr uint64_t kRefusalWindow = 64;
// An antenna enable reaches the RTL this many cycles after the boundary sample
// that the model applies it to. The sample before has left the burst detector
// by then and this one has not reached it yet.
constexpr uint64_t kAntennaDelay = 20;

// Frame frequency tolerance in Hz at a burst's Es/N0, 0 where the Design
// specification (section Frame frequency) states none
double frequency_tolerance(double es_n0) {
  if (es_n0 >= 30.0) return 15.0;
  if (std::fabs(es_n0 - 15.0) < 0.005) return 80.0;
  return 0.0;
}

// Records at one Es/N0 and their frame frequency errors
struct FrequencyGroup {
  int records = 0;
  int misses = 0;
  double worst = 0;
  int worst_burst = -1;
};

int frame_symbol_count(int length) {
  const int codewords = (length + kCodewordData - 1) / kCodewordData;
  const int coded = length + kParity * codewords;
  return 20 + (40 + 8 * coded + 2) / 3;
}

uint64_t read_le(const uint8_t *bytes, int count) {
  uint64_t value = 0;
  for (int k = count - 1; k >= 0; k--) value = value << 8 | bytes[k];
  return value;
}

std::string plusarg(VerilatedContext &context, const std::string &name, const std::string &fallback) {
  const std::string match = context.commandArgsPlusMatch((name + "=").c_str());
  if (match.empty()) return fallback;
  return match.substr(name.size() + 2);
}

struct Latency {
  int burst = 0;
  int timing = 0;
  int base = 0;
  double centre = 0;
  int lag = 0;  // periods a victim's samples spend in the canceller's delay line
  int channel = 0;
  double delay = 0;
  int length = 0;
  long long lock = 0;  // sync lock after the last support sample of the header's last symbol
  uint64_t start = 0;  // matched filter emits the last support sample of the last symbol
  uint64_t end = 0;    // header write response handshake
  long long cycles() const { return (long long)end - (long long)start; }
};

class Testbench {
 public:
  Testbench(VerilatedContext &context, const std::string &folder) : context_(context) {
    std::string error;
    if (!scenario_.load(folder, error)) {
      std::printf("FAIL: %s\n", error.c_str());
      std::exit(1);
    }
    top_ = std::make_unique<Vtb_lrx_backend_wrap>(&context_);
    rng_.seed(uint64_t(scenario_.integer("seed")) * 7919 + 17);
    name_ = scenario_.text("scenario");
    spacing_ = int(scenario_.integer("spacing"));
    enabled_count_ = int(scenario_.enabled.size());
    // With slots every channel keeps its own sample slot in the period, enabled or not
    slots_ = scenario_.has("slots") ? int(scenario_.integer("slots")) : 0;
    period_cycles_ = std::max(uint64_t(spacing_) * (slots_ ? slots_ : enabled_count_), kChannelSpacing);
    payload_check_ = scenario_.text("payload_check");
    latency_mode_ = scenario_.text("latency");
    lock_bound_ = uint64_t(scenario_.integer("lock_bound"));
    for (int channel = 0; channel < kChannels; channel++) {
      rank_[channel] = -1;
      rings_[channel].base = kRingRegion + uint32_t(channel) * kRingStride;
      rings_[channel].log2 = scenario_.ring_log2[channel];
    }
    for (int k = 0; k < enabled_count_; k++) rank_[scenario_.enabled[k]] = k;
    if (scenario_.integer("stalls")) {
      for (Staller *staller : {&aw_stall_, &w_stall_, &b_stall_}) {
        staller->short_probability = 0.02;
        staller->long_probability = 1.0 / 4000;
        staller->short_max = 16;
        staller->long_max = 1440;
      }
    }
    response_latency_ = int(scenario_.integer("response_latency"));
    host_poll_ = uint64_t(scenario_.integer("host_poll"));
    host_free_delay_ = int(scenario_.integer("host_free_delay"));
    if (scenario_.has("host_free_least")) host_free_least_ = int(scenario_.integer("host_free_least"));
    end_bound_ = uint64_t(scenario_.integer("end_bound"));
    if (scenario_.has("stall_bound")) end_bound_ += uint64_t(scenario_.integer("stall_bound"));
    overrun_allowed_ = scenario_.has("expect_overrun");
    part_of_run_ = scenario_.has("parts");

    // Bit-true model with the same settings, fed every boundary sample in the cycle the RTL takes it
    lrx::BackendConfig config;
    config.enable = uint16_t(scenario_.enable);
    antenna_fields_ = scenario_.antenna_enable;
    rtl_antenna_fields_ = scenario_.antenna_enable;
    config.antenna_enable = {uint16_t(antenna_fields_[0]), uint16_t(antenna_fields_[1])};
    diversity_ = antenna_fields_[1] != 0 || !scenario_.antenna_changes.empty();
    config.burst.ramp_delta = int(scenario_.integer("ramp_delta"));
    config.burst.squelch_open = int(scenario_.integer("squelch_open"));
    config.burst.squelch_close = int(scenario_.integer("squelch_close"));
    config.burst.squelch_hang = int(scenario_.integer("squelch_hang"));
    config.burst.bridge_time = int(scenario_.integer("bridge_time"));
    config.burst.noise_shift = int(scenario_.integer("noise_shift"));
    config.sync_threshold = int(scenario_.integer("sync_threshold"));
    config.search_length = int(scenario_.integer("search_length"));
    // Erasure decoding: the scenario's threshold and maximum, the register's
    // reset values where it gives none, and the enable from +erasure
    erasure_.enable = plusarg(context_, "erasure", scenario_.has("erasure_enable") ? scenario_.text("erasure_enable")
                                                                                     : "0") != "0";
    if (scenario_.has("erasure_threshold")) erasure_.threshold = int(scenario_.integer("erasure_threshold"));
    if (scenario_.has("erasure_max")) erasure_.max = int(scenario_.integer("erasure_max"));
    config.erasure = erasure_;
    for (int channel = 0; channel < kChannels; channel++) config.dma.ring_log2_slots[channel] = rings_[channel].log2;
    config.station_time_base = kStationTimeBase;

    // Canceller: the scenario's CANCEL_CTRL, CANCEL_STEP and PHASE_INC values, with the
    // ENABLE bits written only when +cancel (default 1 in a canceller scenario) asks
    canceller_ = scenario_.has("cancel_enable");
    cancel_on_ = plusarg(context_, "cancel", canceller_ ? "1" : "0") != "0";
    if (canceller_) {
      written_enable_ = uint16_t(scenario_.integer("cancel_enable"));
      const std::vector<long long> sources = scenario_.integers("cancel_source");
      const std::vector<long long> increments = scenario_.integers("phase_increment");
      if (sources.size() != kChannels || increments.size() != kChannels) {
        std::printf("FAIL: truth.txt needs 16 cancel sources and 16 phase increments\n");
        std::exit(1);
      }
      for (int channel = 0; channel < kChannels; channel++) {
        cancel_.source[channel] = int(sources[channel]);
        cancel_.phase_increment[channel] = uint32_t(increments[channel]);
      }
      cancel_.step_fast = int(scenario_.integer("cancel_fast"));
      cancel_.step_slow = int(scenario_.integer("cancel_slow"));
      if (scenario_.has("equal_off")) equal_off_ = uint16_t(scenario_.integer("equal_off"));
    }
    enable_ = uint16_t(scenario_.enable);
    for (int channel : scenario_.enabled) latch_victim(channel, 0);
    config.cancel = model_cancel(cancel_on_);
    model_ = std::make_unique<lrx::Backend>(config);
    model_->trace.keep = true;
    // The same chain with cancellation off, for the channels whose records must equal it
    if (cancel_on_ && equal_off_) {
      config.cancel = model_cancel(false);
      model_off_ = std::make_unique<lrx::Backend>(config);
    }
    token_burst_.fill(-1);
  }

  int run(const std::string &records_path, bool verdict);
  void set_trace(bool trace) { trace_ = trace; }
  void set_stop(uint64_t cycle) { stop_at_ = cycle; }

 private:
  struct Ring {
    uint32_t base = 0;
    int log2 = 0;
    uint16_t free = 0;
    uint16_t seen = 0;
    uint32_t expected = 1;
    uint16_t header_responses = 0;
    std::deque<std::pair<uint64_t, uint16_t>> frees;
    std::map<uint16_t, uint64_t> header_cycles;
    uint32_t slots() const { return 1u << log2; }
  };

  void error(const char *format, ...) __attribute__((format(printf, 2, 3)));
  void drive();
  void sample();
  void setup_memory();
  void axi_drive();
  void axi_sample();
  void events_sample();
  void streams_sample();
  void host_poll();
  void check_address(const AxiBurst &burst, int &channel);
  void parse_record(int channel, uint16_t index);
  void check_record(Record &record);
  void check_payload(Record &record);
  void check_frequency(const Record &record, const Burst &burst);
  void check_antennas(const Record &record, const Burst *burst);
  void apply_antenna_changes(int channel, int period);
  void report_antennas();
  int match_burst(const Record &record);
  int symbol_base(double centre, int timing) const;
  uint64_t sample_cycle(int channel, int period) const {
    return period_start(period) + uint64_t(slots_ ? channel : rank_[channel]) * spacing_;
  }
  uint64_t row_cycle(uint64_t row) const {
    const int period = int(row / enabled_count_);
    return sample_cycle(scenario_.enabled[row % enabled_count_], period);
  }
  // Setting changes land half a spacing before the first slot of their period
  uint64_t change_cycle(int period) const { return period_start(period) - spacing_ / 2; }
  lrx::CancelConfig model_cancel(bool on) const {
    lrx::CancelConfig config = cancel_;
    config.enable = on ? written_enable_ : 0;
    return config;
  }
  void latch_victim(int channel, int period);
  bool victim_at(int channel, int period) const;
  void apply_changes();
  void model_token(const lrx::FrameToken &token);
  void count_compute(const lrx::CancelObservation &observation);
  void compare_with_off_model();
  void report_canceller();
  uint64_t period_start(int period) const {
    if (period < 0) return start_cycle_;
    if (period > scenario_.periods) period = scenario_.periods;
    return start_cycle_ + period_offset_[period];
  }
  int period_at(uint64_t cycle) const;
  bool drained() const;
  void report_acquisition();
  void report_load();
  void report_latency();
  void report_frequency();
  void write_records(const std::string &path);
  void model_push(int channel, int period, const int16_t *value);
  lrx::CfSample boundary_sample(int channel, int period, const int16_t *value) const;
  void model_symbol(const lrx::Symbol &symbol);
  void compare_with_model();
  void check_counts();
  bool held(uint64_t cycle) const;

  VerilatedContext &context_;
  std::unique_ptr<Vtb_lrx_backend_wrap> top_;
  Scenario scenario_;
  std::string name_;
  bool trace_ = false;
  uint64_t stop_at_ = 0;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::string first_error_;

  // Boundary schedule
  int spacing_ = 40;
  int enabled_count_ = 16;
  uint64_t period_cycles_ = 640;
  uint64_t start_cycle_ = 0;
  uint64_t next_sample_ = 0;
  std::vector<uint64_t> period_offset_;  // start of every period after the first
  uint64_t samples_sent_ = 0;
  uint64_t total_samples_ = 0;
  std::array<int, kChannels> rank_{};

  // AXI slave
  Memory memory_;
  Staller aw_stall_, w_stall_, b_stall_;
  int response_latency_ = 180;
  bool awready_ = false, wready_ = false, bvalid_ = false;
  std::deque<AxiBurst> outstanding_;
  size_t data_burst_ = 0;
  uint64_t bursts_ = 0, beats_ = 0, header_bursts_ = 0;
  int max_outstanding_ = 0;

  // Host
  std::array<Ring, kChannels> rings_;
  uint64_t host_poll_ = 400;
  int host_free_delay_ = 2000;
  std::vector<Record> records_;

  // Checks
  std::string payload_check_;
  std::string latency_mode_;
  uint64_t lock_bound_ = 3600;
  std::array<std::deque<uint64_t>, kChannels> locks_;
  std::array<int, kChannels> last_match_{};
  std::array<uint64_t, kEventCount> event_count_{};
  std::array<std::array<uint64_t, kChannels>, kEventCount> channel_events_{};
  std::array<std::deque<uint64_t>, kChannels> refusals_;
  std::array<uint64_t, kChannels> last_free_write_{};
  uint64_t end_bound_ = 2200;
  uint64_t longest_end_wait_ = 0;
  bool overrun_allowed_ = false;
  int host_free_least_ = 0;
  // One part of a measurement split over several runs. The statistical limits
  // apply to the sum of the parts, so this run prints its counts for
  // dv/backend/combine_acquisition.py instead of checking them.
  bool part_of_run_ = false;

  // Model
  lrx::ErasureConfig erasure_;
  std::unique_ptr<lrx::Backend> model_;
  size_t model_seen_ = 0;
  std::array<std::vector<size_t>, kChannels> model_records_;
  std::array<long long, kChannels> model_last_base_{};
  std::array<bool, kChannels> model_streaming_{};
  std::array<int, kChannels> model_last_timing_{};
  std::array<std::vector<uint64_t>, kChannels> crc_failures_;
  uint64_t compared_ = 0;

  // Streams inside the back end
  std::array<uint64_t, kChannels> symbol_cycle_{};
  std::array<bool, kChannels> symbol_seen_{};
  uint64_t last_symbol_cycle_ = 0;
  uint64_t symbols_taken_ = 0, symbol_stalls_ = 0, record_stalls_ = 0;
  uint64_t closest_any_ = UINT64_MAX, closest_same_ = UINT64_MAX, closest_same_count_ = 0;
  uint64_t irq_pulses_ = 0;
  uint64_t false_records_ = 0;
  uint64_t bad_codewords_ = 0;
  uint64_t undetected_codewords_ = 0;
  uint64_t longest_lock_wait_ = 0;
  std::vector<Latency> latencies_;
  std::vector<double> timing_errors_, frequency_errors_;
  std::map<double, FrequencyGroup> frequency_groups_;

  // Antennas: ANT_ENABLE fields of the model and, kAntennaDelay cycles later, of the RTL
  bool diversity_ = false;
  std::array<uint32_t, kAntennas> antenna_fields_{};
  std::array<uint32_t, kAntennas> rtl_antenna_fields_{};
  size_t antenna_change_ = 0;
  std::deque<std::pair<uint64_t, std::array<uint32_t, kAntennas>>> rtl_antenna_changes_;
  uint64_t weights_checked_ = 0, powers_checked_ = 0, powers_zero_ = 0;
  int worst_power_error_ = 0;
  std::array<uint64_t, 4> records_by_mask_{};
  std::array<uint64_t, 8> shifts_seen_{};

  // Canceller settings as written, CHAN_ENABLE, and the RTL's retune pulses of this cycle
  bool canceller_ = false;
  bool cancel_on_ = false;
  lrx::CancelConfig cancel_;
  uint16_t written_enable_ = 0;  // CANCEL_CTRL.ENABLE bits as the scenario writes them
  uint16_t enable_ = 0;
  uint16_t retune_ = 0;
  size_t setting_change_ = 0;
  int slots_ = 0;
  // Victim latched at each rising enable (Design specification, Settings and pairings), from which period
  std::array<std::vector<std::pair<int, bool>>, kChannels> victim_from_;
  uint16_t ever_victim_ = 0;
  uint16_t equal_off_ = 0;
  std::unique_ptr<lrx::Backend> model_off_;
  size_t off_seen_ = 0;
  std::array<std::vector<size_t>, kChannels> off_records_;
  uint64_t equal_off_compared_ = 0;

  // The model's canceller computes per victim. A cancelled compute changed the
  // sample of some antenna (headroom mode), a referenced one also had usable
  // symbols, and a one-sided one cancelled one antenna and passed the other.
  struct CancelCount {
    uint64_t computes = 0, cancelled = 0, referenced = 0, one_sided = 0, saturated = 0;
    std::array<uint64_t, 4> clears{};  // at the enable, a retune, a source burst start, an inactive pairing
  };
  std::array<CancelCount, kChannels> cancel_counts_{};
  std::array<int, kChannels> token_burst_{};
  std::array<size_t, kChannels> token_position_{};
  uint64_t interfered_records_ = 0;
  double interfered_worst_hz_ = 0;
};

void Testbench::error(const char *format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (errors_ == 0) first_error_ = text;
  if (errors_ < kMaxErrors) std::printf("ERROR at cycle %" PRIu64 ": %s\n", cycle_, text);
  errors_++;
}

// Memory and rings

void Testbench::setup_memory() {
  // Software clears the sequence word of every slot before it enables a ring
  for (int channel = 0; channel < kChannels; channel++) {
    Ring &ring = rings_[channel];
    for (uint32_t slot = 0; slot < ring.slots(); slot++) {
      uint8_t *bytes = memory_.slot(ring.base + slot * kSlotBytes);
      std::memset(bytes + 28, 0, 4);
    }
  }
}

void Testbench::check_address(const AxiBurst &burst, int &channel) {
  channel = -1;
  if (burst.address < kRingRegion) {
    error("write to 0x%08x outside every ring", burst.address);
    return;
  }
  channel = int((burst.address - kRingRegion) / kRingStride);
  if (channel >= kChannels) {
    error("write to 0x%08x outside every ring", burst.address);
    channel = -1;
    return;
  }
  const Ring &ring = rings_[channel];
  const uint32_t position = (burst.address - ring.base) / kSlotBytes;
  const uint32_t offset = burst.address % kSlotBytes;
  if (position >= ring.slots()) {
    error("channel %d: write to slot %u of a ring of %u slots", channel, position, ring.slots());
    return;
  }
  if (burst.address % kBeatBytes) error("burst address 0x%08x not 16-byte aligned", burst.address);
  if (offset + uint32_t(burst.beats) * kBeatBytes > kSlotBytes)
    error("burst at 0x%08x of %d beats crosses its slot", burst.address, burst.beats);
  if (burst.header && burst.beats != 2) error("header burst at 0x%08x has %d beats", burst.address, burst.beats);
  if (!burst.header && offset < kHeaderBytes) error("data burst at slot offset %u", offset);

  // Ownership: DMA slots are [done, alloc), host slots [free, done)
  const uint16_t done = top_->o_done_index[channel];
  const uint16_t alloc = top_->o_alloc_index[channel];
  const uint16_t dma_slots = uint16_t(alloc - done);
  const uint16_t host_slots = uint16_t(done - ring.free);
  if (uint16_t(alloc - ring.free) > ring.slots())
    error("channel %d: alloc %u free %u exceeds a ring of %u slots", channel, alloc, ring.free, ring.slots());
  bool dma_owned = false;
  for (uint32_t k = 0; k < dma_slots && k < ring.slots(); k++)
    if (uint16_t(done + k) % ring.slots() == position) dma_owned = true;
  for (uint32_t k = 0; k < host_slots && k < ring.slots(); k++) {
    if (uint16_t(ring.free + k) % ring.slots() == position) {
      error("channel %d: write to slot %u which the host owns (free %u, done %u)", channel, position, ring.free,
            done);
      return;
    }
  }
  if (!dma_owned)
    error("channel %d: write to slot %u outside [done %u, alloc %u)", channel, position, done, alloc);
}

// AXI slave

bool Testbench::held(uint64_t cycle) const {
  if (scenario_.holds.empty()) return false;
  const int period = period_at(cycle);
  for (const Hold &hold : scenario_.holds)
    if (period >= hold.first && period <= hold.last) return true;
  return false;
}

void Testbench::axi_drive() {
  const bool slave_held = held(cycle_);
  awready_ = !aw_stall_.stalled(rng_) && !slave_held;
  wready_ = !w_stall_.stalled(rng_) && !slave_held;
  const bool hold = b_stall_.stalled(rng_) || slave_held;
  if (!bvalid_ && !outstanding_.empty()) {
    const AxiBurst &head = outstanding_.front();
    if (head.complete && cycle_ >= head.respond_at && !hold) bvalid_ = true;
  }
  top_->i_awready = awready_;
  top_->i_wready = wready_;
  top_->i_bvalid = bvalid_;
  top_->i_bresp = 0;
  top_->i_bid = 0;
}

void Testbench::axi_sample() {
  // Address
  if (top_->o_awvalid && awready_) {
    AxiBurst burst;
    burst.address = top_->o_awaddr;
    burst.beats = int(top_->o_awlen) + 1;
    burst.address_cycle = cycle_;
    burst.header = burst.address % kSlotBytes == 0;
    if (burst.beats > kMaxBeats) error("burst of %d beats", burst.beats);
    check_address(burst, burst.channel);
    outstanding_.push_back(burst);
    bursts_++;
    if (burst.header) header_bursts_++;
    max_outstanding_ = std::max(max_outstanding_, int(outstanding_.size()));
    if (int(outstanding_.size()) > kMaxOutstanding) error("%zu bursts outstanding", outstanding_.size());
  }

  // Data
  if (top_->o_wvalid) {
    while (data_burst_ < outstanding_.size() && outstanding_[data_burst_].received == outstanding_[data_burst_].beats)
      data_burst_++;
    if (data_burst_ >= outstanding_.size() || outstanding_[data_burst_].address_cycle >= cycle_) {
      error("write data valid before its burst address was taken");
    } else if (wready_) {
      AxiBurst &burst = outstanding_[data_burst_];
      const bool last = burst.received == burst.beats - 1;
      if (bool(top_->o_wlast) != last)
        error("WLAST %d on beat %d of %d at 0x%08x", int(top_->o_wlast), burst.received, burst.beats, burst.address);
      const uint32_t address = burst.address + uint32_t(burst.received) * kBeatBytes;
      if (burst.channel >= 0) {
        uint8_t *slot = memory_.slot(address & ~uint32_t(kSlotBytes - 1));
        const uint32_t offset = address % kSlotBytes;
        const uint32_t strobe = top_->o_wstrb;
        for (int lane = 0; lane < kBeatBytes; lane++) {
          if (strobe >> lane & 1) slot[offset + lane] = uint8_t(top_->o_wdata[lane / 4] >> (8 * (lane % 4)));
        }
      }
      burst.received++;
      beats_++;
      if (burst.received == burst.beats) {
        burst.complete = true;
        burst.respond_at = cycle_ + uint64_t(response_latency_);
      }
    }
  }

  // Response
  if (bvalid_ && top_->o_bready) {
    const AxiBurst burst = outstanding_.front();
    outstanding_.pop_front();
    if (data_burst_ > 0) data_burst_--;
    bvalid_ = false;
    if (burst.header && burst.channel >= 0) {
      Ring &ring = rings_[burst.channel];
      const uint16_t index = ring.header_responses++;
      const uint32_t position = (burst.address - ring.base) / kSlotBytes;
      if (position != index % ring.slots())
        error("channel %d: header response %u is for slot %u, expected slot %u", burst.channel, index, position,
              index % ring.slots());
      ring.header_cycles[index] = cycle_;
    }
  }
}

// Events

void Testbench::events_sample() {
  const uint32_t valid = top_->o_event_valid;
  if (top_->o_irq_records) irq_pulses_++;
  if (!valid) return;
  for (int event = 0; event < kEventCount; event++) {
    if (!(valid >> event & 1)) continue;
    event_count_[event]++;
    const int channel = top_->o_event_channel[event];
    channel_events_[event][channel]++;
    if (event == kCrcFailure) crc_failures_[channel].push_back(cycle_);
    if (trace_) {
      std::printf("event %s channel %d cycle %" PRIu64 " period %d\n", kEventNames[event], channel, cycle_,
                  period_at(cycle_));
    }
    switch (event) {
      case kSyncLock:
        locks_[channel].push_back(cycle_);
        break;
      case kRingFullDrop: {
        // The drop comes at the frame's open, so it resolves the newest lock
        if (locks_[channel].empty()) {
          error("channel %d: ring-full drop without a sync lock", channel);
        } else {
          locks_[channel].pop_back();
        }
        // The room check sees the free index of a cycle or two before
        const Ring &ring = rings_[channel];
        const uint16_t used = uint16_t(top_->o_alloc_index[channel] - ring.free);
        if (used < ring.slots() && cycle_ - last_free_write_[channel] > 4)
          error("channel %d: ring-full drop with %u of %u slots in use", channel, used, ring.slots());
        break;
      }
      case kBurstStart: {
        // Period of the matched-filter sample that fired the detector, in air time
        int period = period_at(cycle_ > 48 ? cycle_ - 48 : 0);
        if (victim_at(channel, period - lrx::CANCEL_DELAY)) period -= lrx::CANCEL_DELAY;
        for (int id : scenario_.by_channel[channel]) {
          Burst &burst = scenario_.bursts[id];
          if (period >= burst.centre0 - 12 && period <= burst.centre(24)) burst.detected = true;
        }
        break;
      }
      case kOverrun:
        // A refused open comes right after its lock and ends that frame with
        // nothing written. An overrun later in a frame closes its record.
        if (!overrun_allowed_) {
          error("channel %d: overrun", channel);
        } else if (!locks_[channel].empty() && cycle_ - locks_[channel].back() <= kRefusalWindow) {
          refusals_[channel].push_back(locks_[channel].back());
          locks_[channel].pop_back();
        }
        break;
      case kBusError:
        error("channel %d: bus error event without an error response", channel);
        break;
      default:
        break;
    }
  }
}

// Symbols the detector takes: the closest two of any channel and of one channel

void Testbench::streams_sample() {
  if (top_->o_symbol_stalled) symbol_stalls_++;
  if (top_->o_record_stalled) record_stalls_++;
  if (!top_->o_symbol_taken) return;
  const int channel = top_->o_symbol_channel;
  if (symbols_taken_) closest_any_ = std::min(closest_any_, cycle_ - last_symbol_cycle_);
  if (symbol_seen_[channel]) {
    const uint64_t gap = cycle_ - symbol_cycle_[channel];
    if (gap < closest_same_) {
      closest_same_ = gap;
      closest_same_count_ = 0;
    }
    if (gap == closest_same_) closest_same_count_++;
  }
  symbol_seen_[channel] = true;
  symbol_cycle_[channel] = cycle_;
  last_symbol_cycle_ = cycle_;
  symbols_taken_++;
}

// Host

void Testbench::host_poll() {
  for (int channel : scenario_.enabled) {
    Ring &ring = rings_[channel];
    const uint16_t done = top_->o_done_index[channel];
    while (ring.seen != done) {
      if (uint16_t(done - ring.seen) > ring.slots()) {
        error("channel %d: done index %u runs %u ahead of the host", channel, done, uint16_t(done - ring.seen));
        ring.seen = done;
        break;
      }
      parse_record(channel, ring.seen);
      ring.seen++;
    }
  }
}

void Testbench::parse_record(int channel, uint16_t index) {
  Ring &ring = rings_[channel];
  const uint32_t address = ring.base + (index % ring.slots()) * kSlotBytes;
  uint8_t *slot = memory_.slot(address);
  Record record;
  record.channel = channel;
  record.index = index;
  record.found_cycle = cycle_;
  record.time_stamp = read_le(slot, 8);
  record.length = int(read_le(slot + 8, 2));
  record.frame_type = slot[10] & 0xF;
  record.shift = slot[10] >> 4 & 7;
  record.shifted = slot[10] >> 7;
  record.frame_sequence = slot[11];
  record.channel_field = slot[12];
  record.antennas = slot[12] >> 4 & 3;
  record.status = slot[13];
  record.power[0] = int(read_le(slot + 14, 2));
  record.timing = int(read_le(slot + 16, 2));
  record.frequency = int(int16_t(read_le(slot + 18, 2)));
  record.corrected_bytes = int(read_le(slot + 20, 2));
  record.failed_codewords = int(read_le(slot + 22, 2));
  record.payload_bytes = int(read_le(slot + 24, 2));
  record.power[1] = int(read_le(slot + 26, 2));
  record.sequence = uint32_t(read_le(slot + 28, 4));
  std::copy(slot, slot + kHeaderBytes, record.header.begin());
  const int bytes = std::min(record.payload_bytes, kSlotBytes - kHeaderBytes);
  record.payload.assign(slot + kHeaderBytes, slot + kHeaderBytes + bytes);

  auto header = ring.header_cycles.find(index);
  if (header == ring.header_cycles.end()) {
    error("channel %d: done index passed slot %u before its header response", channel, index);
  } else {
    record.header_cycle = header->second;
    ring.header_cycles.erase(header);
  }

  if (record.sequence != ring.expected) {
    error("channel %d slot %u: record sequence %u, expected %u", channel, index, record.sequence, ring.expected);
  }
  ring.expected = ring.expected == 0xFFFFFFFFu ? 1 : ring.expected + 1;

  // Consume: clear the sequence word and free the slot a little later
  std::memset(slot + 28, 0, 4);
  uint64_t when = cycle_ + host_free_least_ + std::uniform_int_distribution<int>(0, host_free_delay_)(rng_);
  if (!ring.frees.empty()) when = std::max(when, ring.frees.back().first);
  ring.frees.emplace_back(when, uint16_t(index + 1));

  check_record(record);
  records_.push_back(record);
  if (record.burst >= 0) scenario_.bursts[record.burst].record = int(records_.size()) - 1;
}

int Testbench::match_burst(const Record &record) {
  const auto &list = scenario_.by_channel[record.channel];
  for (int position = 0; position < int(list.size()); position++) {
    const Burst &burst = scenario_.bursts[list[position]];
    if (!burst.signal || burst.length != record.length || burst.frame_type != record.frame_type ||
        burst.sequence != record.frame_sequence)
      continue;
    if (position < last_match_[record.channel] || burst.record >= 0) {
      error("channel %d: record for burst %d out of air order or duplicated", record.channel, burst.id);
      return -1;
    }
    last_match_[record.channel] = position + 1;
    return burst.id;
  }
  return -1;
}

int Testbench::symbol_base(double centre, int timing) const {
  // Symbols sit at base + mu with base congruent to timing[15:14] modulo 4
  const int residue = timing >> 14;
  const double mu = (timing & 0x3FFF) / 16384.0;
  return residue + 4 * int(std::lround((centre - mu - residue) / 4.0));
}

void Testbench::check_record(Record &record) {
  const int channel = record.channel;
  if ((record.channel_field & 0xCF) != channel)
    error("channel %d: record says channel %d (byte 12 is 0x%02x)", channel, record.channel_field & 0xF,
          record.channel_field);
  // Bits 4 and 5 belong to erasure decoding, bit 6 to a victim of the canceller, and a conflict is a
  // failed codeword
  const int unused = (erasure_.enable ? 0x84 : 0xB4) | (ever_victim_ >> channel & 1 ? 0 : 0x40);
  if (record.status & unused) error("channel %d: status 0x%02x", channel, record.status);
  if ((record.status & 0x20) && !(record.status & 8))
    error("channel %d: status 0x%02x has a conflict without a failed codeword", channel, record.status);
  if (bool(record.status & 8) != (record.failed_codewords != 0))
    error("channel %d: status 0x%02x with failed codewords 0x%04x", channel, record.status, record.failed_codewords);
  if (record.length < 1 || record.length > 2000) error("channel %d: length %d", channel, record.length);
  const int codewords = (record.length + kCodewordData - 1) / kCodewordData;
  if (record.failed_codewords >> codewords) error("channel %d: failed codewords 0x%04x", channel, record.failed_codewords);
  if (record.payload_bytes > record.length)
    error("channel %d: %d payload bytes for length %d", channel, record.payload_bytes, record.length);
  if ((record.status & 3) == 0 && record.payload_bytes != record.length)
    error("channel %d: complete record with %d of %d bytes", channel, record.payload_bytes, record.length);

  record.burst = match_burst(record);
  const Burst *burst = record.burst >= 0 ? &scenario_.bursts[record.burst] : nullptr;
  check_antennas(record, burst);

  // Frame accounting: the oldest open lock of the channel ends here
  if (locks_[channel].empty()) {
    error("channel %d: record without a sync lock", channel);
  } else {
    const uint64_t lock = locks_[channel].front();
    locks_[channel].pop_front();
    record.lock_cycle = lock;
    const int symbols = burst ? burst->symbols : frame_symbol_count(record.length);
    const int lock_period = period_at(lock);
    const uint64_t allowed = period_start(lock_period + symbols * kSamplesPerSymbol) - period_start(lock_period) +
                             lock_bound_;
    const uint64_t waited = record.header_cycle - lock;
    longest_lock_wait_ = std::max(longest_lock_wait_, waited);
    if (record.header_cycle < lock || waited > allowed)
      error("channel %d: record %" PRIu64 " cycles after its lock, allowed %" PRIu64, channel, waited, allowed);
  }

  check_payload(record);
  if (!burst) return;

  // Sync to record: the frame's symbol count plus the back-end latency bound,
  // counted from the matched filter's last support sample of the last symbol,
  // which a victim's samples reach CANCEL_DELAY periods later
  const int last_base = int(std::floor(burst->centre(burst->symbols - 1)));
  const int delay = victim_at(channel, last_base) ? lrx::CANCEL_DELAY : 0;
  const uint64_t frame_end = sample_cycle(channel, last_base + 2 + delay) + kMatchedFilterLatency;
  if (record.header_cycle > frame_end) {
    const uint64_t waited = record.header_cycle - frame_end;
    longest_end_wait_ = std::max(longest_end_wait_, waited);
    if (waited > end_bound_)
      error("channel %d burst %d: record %" PRIu64 " cycles after the frame's end, bound %" PRIu64, channel,
            burst->id, waited, end_bound_);
  }

  // Time stamp: the period in which the last sync symbol's centre sample left the matched filter
  const int sync_base = symbol_base(burst->centre(19), record.timing);
  if (sync_base >= 0 && sync_base + 1 < scenario_.periods) {
    const uint64_t stamp = record.time_stamp - kStationTimeBase;
    const uint64_t low = period_start(sync_base) + kMatchedFilterLatency;
    const uint64_t high = period_start(sync_base + 1) + kMatchedFilterLatency;
    if (stamp < low || stamp >= high)
      error("channel %d burst %d: time stamp cycle %" PRIu64 " outside period %d [%" PRIu64 ", %" PRIu64 ")", channel,
            burst->id, stamp, sync_base, low, high);
  }
  const double centre = sync_base + (record.timing & 0x3FFF) / 16384.0;
  timing_errors_.push_back((centre - burst->centre(19)) / kSamplesPerSymbol);
  check_frequency(record, *burst);

  // Latency from the matched filter's last support sample of the last symbol.
  // The estimate is tracked from symbol to symbol, so we place the last symbol
  // by its true centre, which the scenario keeps 0.2 sample or more off the
  // sample grid, and check that the record's estimate does not cross the grid.
  // A victim's last symbol leaves its matched filter CANCEL_DELAY periods late.
  const bool measured = burst->group == "one" || burst->group.rfind("round", 0) == 0;
  if (measured || burst->group == "other") {
    const double last_centre = burst->centre(burst->symbols - 1);
    const double fraction = last_centre - std::floor(last_centre);
    const double estimate_error = centre - burst->centre(19);
    const bool placed = fraction >= 0.1 && fraction <= 0.9 &&
                        std::floor(last_centre + estimate_error) == std::floor(last_centre);
    if (measured && !placed)
      error("channel %d burst %d: last symbol at sample fraction %.3f, estimate %.3f samples off, cannot place it",
            channel, burst->id, fraction, estimate_error);
    if (placed) {
      const int last_base = int(std::floor(last_centre));
      const int header_base = int(std::floor(burst->centre(33)));
      Latency latency;
      latency.burst = burst->id;
      latency.channel = channel;
      latency.delay = burst->delay;
      latency.length = burst->length;
      latency.timing = record.timing;
      latency.base = last_base;
      latency.centre = last_centre;
      latency.lag = delay;
      latency.start = sample_cycle(channel, last_base + 2 + delay) + kMatchedFilterLatency;
      latency.end = record.header_cycle;
      latency.lock = (long long)record.lock_cycle -
                     (long long)(sample_cycle(channel, header_base + 2 + delay) + kMatchedFilterLatency);
      latencies_.push_back(latency);
    }
  }
}

// The record's weights and powers against the rules of the Design
// specification, section Two-antenna diversity, and the levels that were sent
void Testbench::check_antennas(const Record &record, const Burst *burst) {
  const int channel = record.channel;
  records_by_mask_[record.antennas]++;
  shifts_seen_[record.shift]++;
  if (record.antennas == 0) error("channel %d: record with no antenna taking part", channel);
  if (record.antennas != 3 && record.shift != 0)
    error("channel %d: weight shift %d with one antenna taking part", channel, record.shift);
  if (!burst) return;

  if (burst->weights_known) {
    weights_checked_++;
    const bool shifted_good = burst->expect_shifted == '-' || (burst->expect_shifted == 'B') == (record.shifted == 1);
    if (record.antennas != burst->expect_mask || !shifted_good || record.shift < burst->shift_low ||
        record.shift > burst->shift_high)
      error("channel %d burst %d: antennas %d, shifted %c, shift %d; the levels sent give antennas %d, shifted %c, "
            "shift %d to %d",
            channel, burst->id, record.antennas, record.shifted ? 'B' : 'A', record.shift, burst->expect_mask,
            burst->expect_shifted, burst->shift_low, burst->shift_high);
  }
  const int tolerance = int(scenario_.integer("power_tolerance"));
  for (int antenna = 0; antenna < kAntennas; antenna++) {
    const int expected = burst->expect_power[antenna];
    if (expected < 0) continue;
    const int difference = record.power[antenna] - expected;
    if (expected == 0) {
      powers_zero_++;
      if (difference != 0)
        error("channel %d burst %d: power %c %d, expected 0 for an antenna that is off or silent", channel,
              burst->id, 'A' + antenna, record.power[antenna]);
      continue;
    }
    powers_checked_++;
    if (std::abs(difference) > std::abs(worst_power_error_)) worst_power_error_ = difference;
    if (std::abs(difference) > tolerance)
      error("channel %d burst %d: power %c %d, the level sent gives %d (+-%d)", channel, burst->id, 'A' + antenna,
            record.power[antenna], expected, tolerance);
  }
  if (diversity_)
    std::printf("channel %d burst %d: antennas %d, shifted %c, shift %d, power A %d (sent %d), power B %d (sent %d)\n",
                channel, burst->id, record.antennas, record.shifted ? 'B' : 'A', record.shift, record.power[0],
                burst->expect_power[0], record.power[1], burst->expect_power[1]);
}

void Testbench::report_antennas() {
  std::printf("antennas: records with A alone %" PRIu64 ", B alone %" PRIu64 ", both %" PRIu64
              "; weights checked against the sent levels %" PRIu64 ", powers %" PRIu64
              " (worst %+d), powers of silent antennas %" PRIu64 "\n",
              records_by_mask_[1], records_by_mask_[2], records_by_mask_[3], weights_checked_, powers_checked_,
              worst_power_error_, powers_zero_);
  std::printf("weight shifts seen:");
  for (int shift = 0; shift < 8; shift++) std::printf(" %d:%" PRIu64, shift, shifts_seen_[shift]);
  std::printf("\n");
}

// The antenna enables of a channel change at its sample of the given period,
// for the model at once and for the RTL a little later
void Testbench::apply_antenna_changes(int channel, int period) {
  const auto &changes = scenario_.antenna_changes;
  bool changed = false;
  for (size_t k = antenna_change_; k < changes.size() && changes[k].period <= period; k++) {
    const AntennaChange &change = changes[k];
    if (change.channel != channel || change.period != period) continue;
    const uint32_t bit = 1u << channel;
    for (int antenna = 0; antenna < kAntennas; antenna++) {
      uint32_t &field = antenna_fields_[antenna];
      field = change.enable[antenna] ? field | bit : field & ~bit;
    }
    changed = true;
    if (trace_)
      std::printf("antenna enables of channel %d: A %d B %d from period %d, cycle %" PRIu64 "\n", channel,
                  int(change.enable[0]), int(change.enable[1]), period, cycle_);
  }
  while (antenna_change_ < changes.size() && changes[antenna_change_].period < period) antenna_change_++;
  if (!changed) return;
  model_->set_antenna_enable({uint16_t(antenna_fields_[0]), uint16_t(antenna_fields_[1])});
  rtl_antenna_changes_.push_back({cycle_ + kAntennaDelay, antenna_fields_});
}

// Frame frequency in the record against the offset that was sent
void Testbench::check_frequency(const Record &record, const Burst &burst) {
  const double error_hz = record.frequency * 10500.0 / 65536.0 - burst.offset_hz;
  // No tolerance is stated beside an adjacent-channel source, so a victim's frame is only reported
  if (burst.role == "victim") {
    interfered_records_++;
    if (std::fabs(error_hz) > std::fabs(interfered_worst_hz_)) interfered_worst_hz_ = error_hz;
    return;
  }
  frequency_errors_.push_back(error_hz);
  FrequencyGroup &group = frequency_groups_[burst.es_n0];
  group.records++;
  if (std::fabs(error_hz) > std::fabs(group.worst) || group.worst_burst < 0) {
    group.worst = error_hz;
    group.worst_burst = burst.id;
  }
  const double tolerance = frequency_tolerance(burst.es_n0);
  if (tolerance > 0 && std::fabs(error_hz) > tolerance) {
    group.misses++;
    std::printf("channel %d burst %d at %.2f dB: frequency field %d (%+.1f Hz) for %+.1f Hz sent, %+.1f Hz off, "
                "beyond +-%.0f Hz\n",
                record.channel, burst.id, burst.es_n0, record.frequency, record.frequency * 10500.0 / 65536.0,
                burst.offset_hz, error_hz, tolerance);
  }
}

void Testbench::check_payload(Record &record) {
  const Burst *burst = record.burst >= 0 ? &scenario_.bursts[record.burst] : nullptr;
  const int codewords = (record.length + kCodewordData - 1) / kCodewordData;
  if (payload_check_ == "accuracy") return;

  // A record of a frame that was sent, against what the frame generator expects
  if (burst && payload_check_ == "strict") {
    const bool erasure = erasure_.enable && burst->erasure_known;
    const std::vector<uint8_t> &sent = burst->delivered.empty() ? burst->payload : burst->delivered;
    const std::vector<uint8_t> &data =
        erasure ? (burst->erasure_delivered.empty() ? burst->payload : burst->erasure_delivered) : sent;
    const int failed = erasure ? burst->erasure_failed : burst->expect_failed;
    const int corrected = erasure ? burst->erasure_corrected : burst->injected;
    if ((record.status & 3) != burst->expect_status)
      error("channel %d burst %d: status 0x%02x, expected close %d", record.channel, burst->id, record.status,
            burst->expect_status);
    if (burst->check == "strict" && burst->expect_status == 0) {
      if (record.failed_codewords != failed)
        error("channel %d burst %d: failed codewords 0x%04x, expected 0x%04x", record.channel, burst->id,
              record.failed_codewords, failed);
      if (record.payload != data) error("channel %d burst %d: payload differs", record.channel, burst->id);
      if (record.corrected_bytes != corrected)
        error("channel %d burst %d: %d bytes corrected, the reference decoder changes %d", record.channel,
              burst->id, record.corrected_bytes, corrected);
      if (erasure && (record.status & 0x38) != burst->erasure_status)
        error("channel %d burst %d: status 0x%02x, the reference decoder gives failed, errata and conflict bits "
              "0x%02x",
              record.channel, burst->id, record.status, burst->erasure_status);
      return;
    }
  }

  // Otherwise every codeword not flagged failed must be data that was sent. A
  // false lock on noise gives a record that matches no frame, which passes only
  // when nothing in it is delivered as good.
  if (!burst) {
    false_records_++;
    std::printf("channel %d: record of length %d type %d sequence %d status 0x%02x with %d payload bytes matches no "
                "frame sent\n",
                record.channel, record.length, record.frame_type, record.frame_sequence, record.status,
                record.payload_bytes);
  }
  for (int codeword = 0; codeword < codewords; codeword++) {
    const int start = codeword * kCodewordData;
    const int end = std::min(record.length, start + kCodewordData);
    if (end > record.payload_bytes) break;
    if (record.failed_codewords >> codeword & 1) continue;
    const bool same = burst && std::equal(record.payload.begin() + start, record.payload.begin() + end,
                                          burst->payload.begin() + start);
    if (!same) {
      bad_codewords_++;
      // Below the decoder's operating point a codeword can lie within three
      // bytes of another one. The model comparison still holds it exactly.
      if (burst && burst->check != "strict") {
        undetected_codewords_++;
        std::printf("channel %d burst %d: codeword %d decoded to other data without a failure flag\n",
                    record.channel, burst->id, codeword);
        continue;
      }
      error("channel %d: codeword %d of a record (length %d type %d sequence %d, %s) delivered as good with "
            "data that was not sent",
            record.channel, codeword, record.length, record.frame_type, record.frame_sequence,
            burst ? "matches a frame sent" : "matches no frame sent");
    }
  }
}

// Model

lrx::CfSample Testbench::boundary_sample(int channel, int period, const int16_t *value) const {
  lrx::CfSample sample;
  sample.channel = channel;
  sample.period = period & 0xFF;
  for (int antenna = 0; antenna < kAntennas; antenna++) {
    sample.lane[antenna].i = value[3 * antenna];
    sample.lane[antenna].q = value[3 * antenna + 1];
    sample.lane[antenna].exponent = value[3 * antenna + 2];
  }
  sample.cycle = cycle_;
  return sample;
}

void Testbench::model_push(int channel, int period, const int16_t *value) {
  const lrx::CfSample sample = boundary_sample(channel, period, value);
  model_->push(sample);

  // What the push produced, then a fresh trace so that nothing piles up
  lrx::Trace &trace = model_->trace;
  for (const lrx::Symbol &symbol : trace.symbols) model_symbol(symbol);
  for (const lrx::FrameToken &token : trace.frame_tokens) model_token(token);
  for (const lrx::CancelCompute &compute : trace.cancel) count_compute(compute.observation);
  model_->trace = lrx::Trace{};
  model_->trace.keep = true;
  for (; model_seen_ < model_->records.size(); model_seen_++)
    model_records_[model_->records[model_seen_].channel].push_back(model_seen_);

  if (!model_off_) return;
  model_off_->push(sample);
  for (; off_seen_ < model_off_->records.size(); off_seen_++)
    off_records_[model_off_->records[off_seen_].channel].push_back(off_seen_);
}

// Payload symbols of the model's frames against the bits sent. A token carries one
// symbol's bits (two in the first, the rest of the last header symbol).
void Testbench::model_token(const lrx::FrameToken &token) {
  const int channel = token.channel;
  if (token.kind == lrx::FrameKind::Open) {
    token_burst_[channel] = -1;
    for (int id : scenario_.by_channel[channel]) {
      const Burst &burst = scenario_.bursts[id];
      if (burst.signal && !burst.bits.empty() && burst.length == token.header.length &&
          burst.frame_type == token.header.frame_type && burst.sequence == token.header.frame_sequence) {
        token_burst_[channel] = id;
        token_position_[channel] = 0;
      }
    }
    return;
  }
  if (token.kind != lrx::FrameKind::Bits || token_burst_[channel] < 0) {
    token_burst_[channel] = -1;
    return;
  }
  Burst &burst = scenario_.bursts[token_burst_[channel]];
  size_t &position = token_position_[channel];
  if (position + token.bit_count > burst.bits.size()) {
    error("channel %d burst %d: the model's frame has more payload bits than were sent", channel, burst.id);
    token_burst_[channel] = -1;
    return;
  }
  int sent = 0;
  for (int k = 0; k < token.bit_count; k++) sent = sent << 1 | (burst.bits[position + k] == '1');
  burst.symbols_decided++;
  if (sent != token.bits) burst.symbol_errors++;
  position += token.bit_count;
  if (token.last) token_burst_[channel] = -1;
}

void Testbench::count_compute(const lrx::CancelObservation &observation) {
  CancelCount &count = cancel_counts_[observation.channel];
  count.computes++;
  if (observation.cancelled[0] || observation.cancelled[1]) count.cancelled++;
  if (observation.cancelled[0] != observation.cancelled[1] && (enable_ & antenna_fields_[1]) >> observation.channel & 1)
    count.one_sided++;
  if (observation.referenced) count.referenced++;
  if (observation.saturated) count.saturated++;
  for (int cause = 0; cause < 4; cause++)
    if (observation.clear_cause >> cause & 1) count.clears[cause]++;
}

// A channel's victim flag from a rising enable on, as the canceller latches it
void Testbench::latch_victim(int channel, int period) {
  const bool victim = cancel_on_ && (enable_ >> channel & 1) && (written_enable_ >> channel & 1);
  victim_from_[channel].push_back({period, victim});
  if (victim) ever_victim_ |= uint16_t(1u << channel);
}

bool Testbench::victim_at(int channel, int period) const {
  bool victim = false;
  for (const auto &[from, value] : victim_from_[channel])
    if (from <= period) victim = value;
  return victim;
}

// Register writes of the scenario, in the RTL and both models before the period's samples
void Testbench::apply_changes() {
  retune_ = 0;
  const auto &changes = scenario_.setting_changes;
  while (setting_change_ < changes.size() && change_cycle(changes[setting_change_].period) <= cycle_) {
    const SettingChange &change = changes[setting_change_++];
    const int channel = change.channel;
    const uint16_t bit = uint16_t(1u << channel);
    if (trace_)
      std::printf("%s of channel %d before period %d, cycle %" PRIu64 "\n", change.kind.c_str(), channel, change.period,
                  cycle_);
    if (change.kind == "enable") {
      const uint16_t enable = change.values[0] ? enable_ | bit : enable_ & ~bit;
      if (enable == enable_) continue;
      enable_ = enable;
      latch_victim(channel, change.period);
      model_->set_enable(enable_);
      if (model_off_) model_off_->set_enable(enable_);
      continue;
    }
    if (change.kind == "phase_inc") {
      cancel_.phase_increment[channel] = uint32_t(change.values[0]);
      retune_ |= bit;
    } else {
      written_enable_ = change.values[0] ? written_enable_ | bit : written_enable_ & ~bit;
      cancel_.source[channel] = int(change.values[1]);
    }
    model_->set_cancel(model_cancel(cancel_on_));
    if (model_off_) model_off_->set_cancel(model_cancel(false));
    if (change.kind == "phase_inc") {
      model_->retune(channel);
      if (model_off_) model_off_->retune(channel);
    }
  }
}

// A symbol's base moves by 4 samples, by 5 where a sample is stuffed (the
// sender's symbol clock is slow) and by 3 where one slips (it is fast).
void Testbench::model_symbol(const lrx::Symbol &symbol) {
  const int channel = symbol.channel;
  const long long now = period_at(cycle_);
  const long long base = now - ((now - symbol.period) & 255);
  const long long step = base - model_last_base_[channel];
  const int previous = model_last_timing_[channel];
  model_last_base_[channel] = base;
  model_last_timing_[channel] = symbol.timing;
  if (symbol.burst_start) {
    model_streaming_[channel] = true;
    return;
  }
  if (!model_streaming_[channel]) return;
  for (int id : scenario_.by_channel[channel]) {
    Burst &burst = scenario_.bursts[id];
    if (!burst.signal || burst.drift_ppm == 0 || base < burst.centre(34) || base > burst.centre(burst.symbols - 1) + 2)
      continue;
    // A small step across the 16-bit boundary, either way
    if ((previous >= 0xC000 && symbol.timing < 0x4000) || (previous < 0x4000 && symbol.timing >= 0xC000)) burst.wraps++;
    if (step == 3) burst.slips++;
    if (step == 5) burst.stuffs++;
    if (step < 3 || step > 5) error("channel %d: model symbol base moved by %lld in burst %d", channel, step, id);
  }
}

// Every record against the model's record with the same time stamp. The model
// frees every slot at once and knows no AXI stalls, so it has records where
// the RTL dropped a frame for a full ring or refused an open, and it never
// closes a record as an overrun.
void Testbench::compare_with_model() {
  for (int channel : scenario_.enabled) {
    const std::vector<size_t> &expected = model_records_[channel];
    size_t next = 0;
    uint64_t skipped = 0;
    for (const Record &record : records_) {
      if (record.channel != channel) continue;
      size_t found = next;
      while (found < expected.size()) {
        const lrx::Record &reference = model_->records[expected[found]];
        if (reference.bytes.size() >= size_t(kHeaderBytes) &&
            std::equal(record.header.begin(), record.header.begin() + 12, reference.bytes.begin()))
          break;
        found++;
      }
      if (found == expected.size()) {
        error("channel %d: record %u (time stamp 0x%016" PRIx64 ", length %d) is not among the model's records "
              "after its previous match",
              channel, record.index, record.time_stamp, record.length);
        continue;
      }
      skipped += found - next;
      next = found + 1;
      compared_++;

      const std::vector<uint8_t> &bytes = model_->records[expected[found]].bytes;
      const bool overrun = (record.status & 3) == 2;
      std::string differences;
      for (int offset = 0; offset < 28; offset++) {
        if (overrun && (offset == 13 || (offset >= 20 && offset < 26))) continue;
        if (record.header[offset] != bytes[offset]) differences += " byte" + std::to_string(offset);
      }
      const size_t model_payload = bytes.size() - kHeaderBytes;
      const size_t length = record.payload.size();
      if (overrun ? length > model_payload : length != model_payload) {
        differences += " payload size " + std::to_string(length) + " (model " + std::to_string(model_payload) + ")";
      } else if (!std::equal(record.payload.begin(), record.payload.end(), bytes.begin() + kHeaderBytes)) {
        differences += " payload";
      }
      if (!differences.empty())
        error("channel %d record %u (length %d status 0x%02x) differs from the model in%s", channel, record.index,
              record.length, record.status, differences.c_str());
    }
    skipped += expected.size() - next;
    const uint64_t dropped = channel_events_[kRingFullDrop][channel] + refusals_[channel].size();
    if (skipped != dropped)
      error("channel %d: %" PRIu64 " model records have no RTL record, and %" PRIu64
            " frames were dropped for a full ring or refused",
            channel, skipped, dropped);
  }
  std::printf("records compared with the bit-true model: %" PRIu64 " of %zu\n", compared_, records_.size());
}

// Event counts per channel against the model, and the totals the scenario asks for
void Testbench::check_counts() {
  const lrx::Counters &model = model_->counters;
  struct Pair {
    Event event;
    const std::array<uint64_t, lrx::NUM_CHANNELS> *count;
  };
  const Pair pairs[] = {{kBurstStart, &model.bursts},         {kSyncLock, &model.locks},
                        {kCrcFailure, &model.crc_fail},       {kCandidateOverflow, &model.cand_overflow},
                        {kAbortedFrame, &model.aborted},      {kFailedCodeword, &model.failed_cw},
                        {kErrataCodeword, &model.errata_cw},  {kConflict, &model.conflict}};
  for (int channel : scenario_.enabled) {
    for (const Pair &pair : pairs) {
      // An overrun or a refused open leaves codewords undecoded that the model decodes
      if ((pair.event == kFailedCodeword || pair.event == kErrataCodeword || pair.event == kConflict) &&
          channel_events_[kOverrun][channel])
        continue;
      const uint64_t seen = channel_events_[pair.event][channel];
      if (seen != (*pair.count)[channel])
        error("channel %d: %" PRIu64 " %s events, the model counts %" PRIu64, channel, seen, kEventNames[pair.event],
              (*pair.count)[channel]);
    }
  }
  for (int event = 0; event < kEventCount; event++) {
    const std::string key = std::string("expect_") + kEventNames[event];
    if (!scenario_.has(key)) continue;
    const std::string wanted = scenario_.text(key);
    const bool at_least = !wanted.empty() && wanted.back() == '+';
    const uint64_t count = std::stoull(wanted);
    const bool good = at_least ? event_count_[event] >= count : event_count_[event] == count;
    std::printf("%s events: %" PRIu64 ", expected %s\n", kEventNames[event], event_count_[event], wanted.c_str());
    if (!good) error("%" PRIu64 " %s events, expected %s", event_count_[event], kEventNames[event], wanted.c_str());
  }
  // The symbols after the header drift by (symbols - 35) * 4 * drift samples, so
  // stuffed less slipped samples must come within a sample and a half of that
  for (const Burst &burst : scenario_.bursts) {
    if (!burst.signal || burst.drift_ppm == 0) continue;
    const double drift = (burst.symbols - 35) * kSamplesPerSymbol * burst.drift_ppm * 1e-6;
    const int net = burst.stuffs - burst.slips;
    std::printf("channel %d burst %d at %+.0f ppm: %d stuffed and %d slipped samples and %d timing wraps after the "
                "header, net %+d for a drift of %+.2f samples\n",
                burst.channel, burst.id, burst.drift_ppm, burst.stuffs, burst.slips, burst.wraps, net, drift);
    if (burst.stuffs == 0 || burst.slips == 0 || burst.wraps == 0)
      error("burst %d: the payload needs a stuffed sample, a slipped one and a timing wrap", burst.id);
    if (std::fabs(net - drift) > 1.5) error("burst %d: net %+d samples for a drift of %+.2f", burst.id, net, drift);
  }

  // A false sync word's header fails its CRC on the decision of its last header symbol
  if (scenario_.has("false_header_symbol")) {
    const int symbol = int(scenario_.integer("false_header_symbol"));
    for (const Burst &burst : scenario_.bursts) {
      if (!burst.signal) continue;
      const uint64_t from = sample_cycle(burst.channel, int(std::floor(burst.centre(symbol))) + 2);
      const uint64_t to = from + kSamplesPerSymbol * period_cycles_;
      bool seen = false;
      for (uint64_t cycle : crc_failures_[burst.channel]) seen = seen || (cycle >= from && cycle < to);
      std::printf("channel %d burst %d: %s CRC failure within a symbol of the false header's end\n", burst.channel,
                  burst.id, seen ? "a" : "no");
      if (!seen) error("channel %d burst %d: no CRC failure for the false sync word", burst.channel, burst.id);
    }
  }
}

// Cycle loop

void Testbench::drive() {
  top_->i_rst_n = cycle_ >= kResetCycles;
  top_->i_station_time = kStationTimeBase + cycle_;

  // Channel and canceller settings
  apply_changes();
  top_->i_enable = enable_;
  top_->i_cancel_enable = cancel_on_ ? written_enable_ : 0;
  top_->i_cancel_fast = uint32_t(cancel_.step_fast);
  top_->i_cancel_slow = uint32_t(cancel_.step_slow);
  top_->i_retune = retune_;
  for (int channel = 0; channel < kChannels; channel++) {
    top_->i_cancel_source[channel] = uint32_t(cancel_.source[channel]);
    top_->i_phase_increment[channel] = cancel_.phase_increment[channel];
  }

  // Antenna enables
  while (!rtl_antenna_changes_.empty() && rtl_antenna_changes_.front().first <= cycle_) {
    rtl_antenna_fields_ = rtl_antenna_changes_.front().second;
    rtl_antenna_changes_.pop_front();
  }
  top_->i_antenna_enable_a = rtl_antenna_fields_[0];
  top_->i_antenna_enable_b = rtl_antenna_fields_[1];

  // Boundary, where a disabled channel's slot stays empty
  top_->i_cf_valid = 0;
  if (samples_sent_ < total_samples_ && cycle_ == next_sample_) {
    const size_t row = size_t(samples_sent_);
    const int channel = scenario_.enabled[row % enabled_count_];
    const int period = int(row / enabled_count_);
    const int16_t *value = &scenario_.samples[row * kSampleWords];
    samples_sent_++;
    next_sample_ = samples_sent_ < total_samples_ ? row_cycle(samples_sent_) : 0;
    if (enable_ >> channel & 1) {
      top_->i_cf_valid = 1;
      top_->i_cf_channel = channel;
      top_->i_cf_period = period & 0xFF;
      top_->i_cf_a_exponent = value[2];
      top_->i_cf_a_i = uint16_t(value[0]) & 0xFFF;
      top_->i_cf_a_q = uint16_t(value[1]) & 0xFFF;
      top_->i_cf_b_exponent = value[5];
      top_->i_cf_b_i = uint16_t(value[3]) & 0xFFF;
      top_->i_cf_b_q = uint16_t(value[4]) & 0xFFF;
      apply_antenna_changes(channel, period);
      model_push(channel, period, value);
    }
  }

  // Host writes of the free indices
  for (int channel = 0; channel < kChannels; channel++) {
    Ring &ring = rings_[channel];
    while (!ring.frees.empty() && ring.frees.front().first <= cycle_) {
      if (ring.free != ring.frees.front().second) last_free_write_[channel] = cycle_;
      ring.free = ring.frees.front().second;
      ring.frees.pop_front();
    }
    top_->i_free_index[channel] = ring.free;
  }

  axi_drive();
}

void Testbench::sample() {
  if (!top_->i_rst_n) return;
  streams_sample();
  axi_sample();
  events_sample();
  if (cycle_ % host_poll_ == 0) host_poll();
}

int Testbench::period_at(uint64_t cycle) const {
  if (cycle < start_cycle_) return 0;
  auto after = std::upper_bound(period_offset_.begin(), period_offset_.end(), cycle - start_cycle_);
  return int(after - period_offset_.begin()) - 1;
}

bool Testbench::drained() const {
  if (!outstanding_.empty() || !top_->o_dma_idle) return false;
  for (int channel = 0; channel < kChannels; channel++) {
    if (!locks_[channel].empty()) return false;
    if (rings_[channel].seen != top_->o_done_index[channel]) return false;
  }
  return true;
}

int Testbench::run(const std::string &records_path, bool verdict) {
  // Settings that stay for the whole run
  top_->i_ramp_delta = uint32_t(scenario_.integer("ramp_delta"));
  top_->i_squelch_open = uint32_t(scenario_.integer("squelch_open"));
  top_->i_squelch_close = uint32_t(scenario_.integer("squelch_close"));
  top_->i_squelch_hang = uint32_t(scenario_.integer("squelch_hang"));
  top_->i_bridge_time = uint32_t(scenario_.integer("bridge_time"));
  top_->i_noise_shift = uint32_t(scenario_.integer("noise_shift"));
  top_->i_sync_threshold = uint32_t(scenario_.integer("sync_threshold"));
  top_->i_search_length = uint32_t(scenario_.integer("search_length"));
  top_->i_erasure_enable = erasure_.enable;
  top_->i_erasure_threshold = uint32_t(erasure_.threshold);
  top_->i_erasure_max = uint32_t(erasure_.max);
  std::printf("erasure decoding %s, threshold %d, maximum %d\n", erasure_.enable ? "enabled" : "disabled",
              erasure_.threshold, erasure_.max);
  top_->i_dma_enable = 1;
  top_->i_irq_count = 1;
  top_->i_irq_timeout = 0;
  top_->i_header_error_clear = 0;
  top_->i_ring_reset = 0;
  for (int channel = 0; channel < kChannels; channel++) {
    top_->i_ring_base[channel] = rings_[channel].base;
    top_->i_ring_log2_slots[channel] = rings_[channel].log2;
  }
  setup_memory();

  // Periods last as long as their samples need, some are stretched to real time
  start_cycle_ = kResetCycles + kStartDelay;
  period_offset_.assign(size_t(scenario_.periods) + 1, 0);
  for (int period = 0; period < scenario_.periods; period++) {
    uint64_t length = period_cycles_;
    for (const Stretch &stretch : scenario_.stretches)
      if (period >= stretch.first && period <= stretch.last) length = std::max(length, stretch.cycles);
    period_offset_[period + 1] = period_offset_[period] + length;
  }
  next_sample_ = start_cycle_;
  total_samples_ = uint64_t(scenario_.periods) * enabled_count_;
  const uint64_t stimulus_end = period_start(scenario_.periods);
  const uint64_t watchdog = stimulus_end + kDrainLimit;
  std::printf("%s: %d periods of %d channels, %" PRIu64 " cycles of stimulus\n", name_.c_str(), scenario_.periods,
              enabled_count_, stimulus_end);

  uint64_t quiet = 0;
  bool timed_out = false;
  while (!context_.gotFinish()) {
    drive();
    top_->i_clk = 0;
    top_->eval();
    sample();
    top_->i_clk = 1;
    top_->eval();
    cycle_++;
    if (errors_ >= kMaxErrors) break;
    if (cycle_ > stimulus_end) {
      quiet = drained() ? quiet + 1 : 0;
      if (quiet >= kQuietCycles) break;
    }
    if (cycle_ == stop_at_) {
      std::printf("stopped at cycle %" PRIu64 " as asked\n", cycle_);
      return 1;
    }
    if (cycle_ >= watchdog) {
      timed_out = true;
      break;
    }
    if (cycle_ % 20000000 == 0) {
      std::fprintf(stderr, "%s: cycle %" PRIu64 " of %" PRIu64 ", %zu records\n", name_.c_str(), cycle_,
                   stimulus_end, records_.size());
    }
  }
  top_->final();
  if (context_.gotFinish()) error("the simulation stopped early (an assertion or $finish)");
  compare_with_model();
  if (model_off_) compare_with_off_model();
  check_counts();
  if (timed_out) {
    error("watchdog: the back end did not drain within %" PRIu64 " cycles after the stimulus", kDrainLimit);
    for (int channel = 0; channel < kChannels; channel++) {
      if (!locks_[channel].empty())
        std::printf("  channel %d: %zu locks without a record, oldest at cycle %" PRIu64 "\n", channel,
                    locks_[channel].size(), locks_[channel].front());
    }
  } else {
    for (int channel = 0; channel < kChannels; channel++) {
      if (!locks_[channel].empty())
        error("channel %d: %zu sync locks ended in no record and no drop", channel, locks_[channel].size());
    }
  }
  if (event_count_[kRecordDone] != records_.size())
    error("%" PRIu64 " record_done events for %zu records", event_count_[kRecordDone], records_.size());
  if (irq_pulses_ != event_count_[kRecordDone])
    error("%" PRIu64 " record interrupts for %" PRIu64 " completions with IRQ_COUNT 1", irq_pulses_,
          event_count_[kRecordDone]);
  if (top_->o_header_error) error("header error latched without an error response");

  // Common figures
  std::printf("cycles %" PRIu64 ", records %zu, AXI bursts %" PRIu64 " (%" PRIu64 " headers), beats %" PRIu64
              ", most outstanding %d\n",
              cycle_, records_.size(), bursts_, header_bursts_, beats_, max_outstanding_);
  std::printf("events:");
  for (int event = 0; event < kEventCount; event++) std::printf(" %s %" PRIu64, kEventNames[event], event_count_[event]);
  std::printf("\n");
  std::printf("symbols taken %" PRIu64 ", closest two %" PRIu64 " cycles apart, closest two of one channel %" PRIu64
              " cycles apart (%" PRIu64 " times); cycles with the symbol stream stalled %" PRIu64
              ", with the record stream stalled %" PRIu64 "\n",
              symbols_taken_, closest_any_, closest_same_, closest_same_count_, symbol_stalls_, record_stalls_);
  std::printf("longest lock to header response: %" PRIu64 " cycles, longest frame end to header response: %" PRIu64
              " cycles (bound %" PRIu64 ")\n",
              longest_lock_wait_, longest_end_wait_, end_bound_);

  report_frequency();
  report_antennas();
  if (canceller_) report_canceller();
  if (payload_check_ == "acquisition") report_acquisition();
  if (payload_check_ == "strict" && latency_mode_ == "none") report_load();
  if (latency_mode_ != "none") report_latency();
  if (payload_check_ == "strict") {
    // Frames without a record must be the ones dropped for a full ring or refused
    std::array<uint64_t, kChannels> missing{};
    for (const Burst &burst : scenario_.bursts) {
      if (!burst.signal || burst.record >= 0) continue;
      if (burst.check == "optional") {
        std::printf("channel %d burst %d (length %d, sequence %d, %.2f dB) has no record, which this frame may "
                    "lack\n",
                    burst.channel, burst.id, burst.length, burst.sequence, burst.es_n0);
        continue;
      }
      missing[burst.channel]++;
      const uint64_t dropped = channel_events_[kRingFullDrop][burst.channel] + refusals_[burst.channel].size();
      if (missing[burst.channel] > dropped)
        error("channel %d burst %d (length %d, sequence %d) has no record", burst.channel, burst.id, burst.length,
              burst.sequence);
    }
    if (event_count_[kRingFullDrop] && !scenario_.has("expect_ring_full_drop"))
      error("%" PRIu64 " ring-full drops", event_count_[kRingFullDrop]);
    std::printf("records matching no frame sent: %" PRIu64 " (false locks, none delivered as good)\n", false_records_);
    if (undetected_codewords_)
      std::printf("codewords decoded to other data without a failure flag, below 20 dB: %" PRIu64 "\n",
                  undetected_codewords_);
  }
  if (!records_path.empty()) write_records(records_path);

  if (errors_) {
    std::printf("FAIL: %d errors, first: %s\n", errors_, first_error_.c_str());
    return 1;
  }
  std::printf(verdict ? "PASS\n" : "harness checks passed\n");
  return 0;
}

// Reports

void Testbench::report_acquisition() {
  int sent = 0, detected = 0, acquired = 0, clean = 0, flagged = 0, noise = 0;
  int sources = 0, sources_acquired = 0, referenced = 0;
  for (const Burst &burst : scenario_.bursts) {
    if (!burst.signal) {
      noise++;
      continue;
    }
    // A source frame only carries the interference, so the share counts the victims' bursts
    if (burst.role == "source") {
      sources++;
      if (burst.record >= 0) sources_acquired++;
      continue;
    }
    sent++;
    if (burst.detected) detected++;
    if (burst.record < 0) continue;
    acquired++;
    const Record &record = records_[burst.record];
    if (record.failed_codewords) flagged++;
    if ((record.status & 0x3F) == 0 && record.payload == burst.payload) clean++;
    if (record.status & 0x40) referenced++;
  }
  auto rms = [](const std::vector<double> &values) {
    double sum = 0;
    for (double v : values) sum += v * v;
    return values.empty() ? 0.0 : std::sqrt(sum / values.size());
  };
  auto peak = [](const std::vector<double> &values) {
    double top = 0;
    for (double v : values) top = std::max(top, std::fabs(v));
    return top;
  };
  const double share = sent ? double(acquired) / sent : 0.0;
  std::printf("acquisition at Es/N0 %s dB: %d bursts sent, %d burst starts on them, %d acquired "
              "(record with the sent header) = %.2f %%, %d with every byte right, %d with failed codewords\n",
              scenario_.text("es_n0").c_str(), sent, detected, acquired, 100.0 * share, clean, flagged);
  std::printf("noise bursts %d, records matching no frame %" PRIu64 ", codewords delivered as good with wrong data %" PRIu64
              "\n",
              noise, false_records_, bad_codewords_);
  if (sources)
    std::printf("source frames %d, %d with a record; victim records with status bit 6: %d of %d\n", sources,
                sources_acquired, referenced, acquired);
  std::printf("timing error at the last sync symbol: rms %.4f, worst %.4f symbol; frequency error rms %.1f Hz, worst %.1f Hz\n",
              rms(timing_errors_), peak(timing_errors_), rms(frequency_errors_), peak(frequency_errors_));
  if (part_of_run_) {
    std::printf("part acquisition sent %d acquired %d noise %d false_records %" PRIu64 " bad_codewords %" PRIu64 "\n",
                sent, acquired, noise, false_records_, bad_codewords_);
    return;
  }
  if (share < 0.98) error("acquired %d of %d bursts (%.2f %%), target 98 %%", acquired, sent, 100.0 * share);
}

// The tolerance holds for 99.9 % of frames, so a group may miss it in one
// record per thousand, and in none below a thousand records
void Testbench::report_frequency() {
  for (const auto &[es_n0, group] : frequency_groups_) {
    const double tolerance = frequency_tolerance(es_n0);
    std::printf("frame frequency at %.2f dB: %d records, worst error %+.1f Hz (burst %d), ", es_n0, group.records,
                group.worst, group.worst_burst);
    if (tolerance == 0) {
      std::printf("no tolerance stated at this Es/N0, not checked\n");
      continue;
    }
    if (part_of_run_) {
      std::printf("%d beyond +-%.0f Hz, allowance taken over all parts\n", group.misses, tolerance);
      std::printf("part frequency es_n0 %.2f records %d misses %d tolerance %.0f\n", es_n0, group.records,
                  group.misses, tolerance);
      continue;
    }
    const int allowed = group.records / 1000;
    std::printf("%d beyond +-%.0f Hz (%d allowed)\n", group.misses, tolerance, allowed);
    if (group.misses > allowed)
      error("%d of %d records at %.2f dB have a frequency more than %.0f Hz off the sent offset, %d allowed",
            group.misses, group.records, es_n0, tolerance, allowed);
  }
  if (interfered_records_)
    std::printf("frame frequency of %" PRIu64 " victim frames beside a source: worst error %+.1f Hz, not checked\n",
                interfered_records_, interfered_worst_hz_);
}

void Testbench::report_load() {
  int sent = 0, delivered = 0;
  for (const Burst &burst : scenario_.bursts) {
    if (!burst.signal) continue;
    sent++;
    if (burst.record >= 0) delivered++;
  }
  std::printf("load: %d frames sent, %d delivered complete, %" PRIu64 " overruns, %" PRIu64 " ring-full drops\n", sent,
              delivered, event_count_[kOverrun], event_count_[kRingFullDrop]);
  std::printf("AXI stalls: AWREADY %" PRIu64 " cycles (longest %d), WREADY %" PRIu64 " (longest %d), BVALID %" PRIu64
              " (longest %d)\n",
              aw_stall_.stalled_cycles, aw_stall_.longest, w_stall_.stalled_cycles, w_stall_.longest,
              b_stall_.stalled_cycles, b_stall_.longest);
}

void Testbench::report_latency() {
  const long long budget_one = scenario_.integer("budget_one");
  const long long budget_all = scenario_.integer("budget_all");
  std::printf("latency: matched filter's last support sample of the last symbol (boundary valid of period "
              "floor(centre)+2 plus %d cycles) to the header write response\n",
              kMatchedFilterLatency);

  // A measured record must come before the first shortened period after its
  // frame end, since shortened periods bring the next samples early
  if (!scenario_.stretches.empty()) {
    for (const Latency &latency : latencies_) {
      if (scenario_.bursts[latency.burst].group == "other") continue;
      const int start_period = latency.base + 2 + latency.lag;
      const Stretch *around = nullptr;
      for (const Stretch &stretch : scenario_.stretches)
        if (start_period >= stretch.first && start_period <= stretch.last) around = &stretch;
      if (!around) {
        error("burst %d: period %d at the frame end is not at its real length", latency.burst, start_period);
      } else if (latency.end >= period_start(around->last + 1)) {
        error("burst %d: header response at cycle %" PRIu64 ", after the real-length periods ending at cycle %" PRIu64,
              latency.burst, latency.end, period_start(around->last + 1));
      }
    }
  }

  if (latency_mode_ == "alone" || latency_mode_ == "loaded") {
    long long worst = 0, worst_other = 0;
    for (const Latency &latency : latencies_) {
      if (scenario_.bursts[latency.burst].group == "other") {
        worst_other = std::max(worst_other, latency.cycles());
        continue;
      }
      std::printf("  channel %d length %4d timing phase %.4f symbol (last centre %.3f, estimate 0x%04x, base %d, "
                  "lock %lld cycles after the header's last support sample): %lld cycles\n",
                  latency.channel, latency.length, latency.delay, latency.centre, latency.timing, latency.base,
                  latency.lock, latency.cycles());
      worst = std::max(worst, latency.cycles());
      if (latency.cycles() > budget_one)
        error("burst %d: latency %lld cycles, budget %lld", latency.burst, latency.cycles(), budget_one);
    }
    std::printf("worst single-channel latency (%s): %lld cycles, budget %lld\n", latency_mode_.c_str(), worst,
                budget_one);
    if (latency_mode_ == "loaded") std::printf("worst latency of the 15 loaded channels' records: %lld cycles\n", worst_other);
  }
  if (latency_mode_ == "all16") {
    // Each record counts from its own channel's last sample. The channels end in
    // the same symbol but at their own timing phases, up to four samples apart.
    std::map<std::string, std::vector<const Latency *>> rounds;
    for (const Latency &latency : latencies_) rounds[scenario_.bursts[latency.burst].group].push_back(&latency);
    long long worst = 0;
    for (const auto &[group, list] : rounds) {
      const Latency *last = nullptr;
      uint64_t first_start = UINT64_MAX;
      long long own = 0;
      for (const Latency *latency : list) {
        if (!last || latency->end > last->end) last = latency;
        first_start = std::min(first_start, latency->start);
        own = std::max(own, latency->cycles());
      }
      std::printf("  %s: %zu records, worst %lld cycles; the last record (channel %d) %lld cycles after its own "
                  "channel's last sample, %lld after the first channel's\n",
                  group.c_str(), list.size(), own, last->channel, last->cycles(),
                  (long long)last->end - (long long)first_start);
      if (list.size() != size_t(kChannels)) error("%s: %zu of 16 records", group.c_str(), list.size());
      if (own > budget_all) error("%s: a record took %lld cycles, budget %lld", group.c_str(), own, budget_all);
      worst = std::max(worst, own);
    }
    std::printf("worst latency with 16 channels ending together: %lld cycles, budget %lld\n", worst, budget_all);
  }
  if (latencies_.empty()) error("no latency was measured");
}

// Records of the channels that the scenario names against the model with
// cancellation off: a victim whose pairing is not active leaves its samples as
// they entered, so its records are those with cancellation off
void Testbench::compare_with_off_model() {
  for (int channel : scenario_.enabled) {
    if (!(equal_off_ >> channel & 1)) continue;
    const std::vector<size_t> &expected = off_records_[channel];
    size_t next = 0;
    for (const Record &record : records_) {
      if (record.channel != channel) continue;
      if (next == expected.size()) {
        error("channel %d record %u (time stamp 0x%016" PRIx64 ") has no record with cancellation off", channel,
              record.index, record.time_stamp);
        continue;
      }
      const std::vector<uint8_t> &bytes = model_off_->records[expected[next++]].bytes;
      const bool same = bytes.size() == kHeaderBytes + record.payload.size() &&
                        std::equal(record.header.begin(), record.header.begin() + 28, bytes.begin()) &&
                        std::equal(record.payload.begin(), record.payload.end(), bytes.begin() + kHeaderBytes);
      if (!same) {
        std::string differences;
        for (int offset = 0; offset < 28 && offset < int(bytes.size()); offset++)
          if (record.header[offset] != bytes[offset]) differences += " byte" + std::to_string(offset);
        error("channel %d record %u (time stamp 0x%016" PRIx64 ") differs from the record with cancellation off "
              "in%s%s",
              channel, record.index, record.time_stamp, differences.c_str(), differences.empty() ? " payload" : "");
        continue;
      }
      equal_off_compared_++;
    }
    if (next != expected.size())
      error("channel %d: %zu records with cancellation off, %zu with it on", channel, expected.size(), next);
  }
  std::printf("records equal to those of the model with cancellation off, on channels 0x%04x: %" PRIu64 "\n",
              equal_off_, equal_off_compared_);
}

// The canceller's work per victim in the model, the records that carry its
// reference flag and the saturation events, with the counts the scenario asks for
void Testbench::report_canceller() {
  uint64_t referenced = 0;
  for (const Record &record : records_)
    if (record.status & 0x40) referenced++;
  std::printf("canceller %s, steps fast %d slow %d, victims 0x%04x\n", cancel_on_ ? "enabled" : "disabled",
              cancel_.step_fast, cancel_.step_slow, ever_victim_);
  uint16_t cancelled = 0, retuned = 0, one_sided = 0;
  for (int channel : scenario_.enabled) {
    const CancelCount &count = cancel_counts_[channel];
    const uint64_t saturations = channel_events_[kCancelSaturation][channel];
    if (count.computes || saturations)
      std::printf("  channel %d: %" PRIu64 " computes, %" PRIu64 " cancelled, %" PRIu64 " referenced, %" PRIu64
                  " with one antenna of two cancelled, clears at the enable %" PRIu64 ", at a retune %" PRIu64
                  ", at a source burst start %" PRIu64 ", with the pairing not active %" PRIu64 ", saturated %" PRIu64
                  " (RTL saturation events %" PRIu64 ")\n",
                  channel, count.computes, count.cancelled, count.referenced, count.one_sided, count.clears[0],
                  count.clears[1], count.clears[2], count.clears[3], count.saturated, saturations);
    if (count.cancelled) cancelled |= uint16_t(1u << channel);
    if (count.one_sided) one_sided |= uint16_t(1u << channel);
    if (count.clears[1]) retuned |= uint16_t(1u << channel);
    // CANCEL_STATUS.SATURATED is sticky, so the register shows whether a channel saturated at all
    if (bool(count.saturated) != bool(saturations))
      error("channel %d: %" PRIu64 " saturation events, the model saturated %" PRIu64 " outputs", channel,
            saturations, count.saturated);
  }
  for (const Burst &burst : scenario_.bursts) {
    if (burst.role != "victim") continue;
    std::printf("  channel %d burst %d at %.2f dB, source level %s: %s, %d of %d payload symbols wrong in the "
                "model\n",
                burst.channel, burst.id, burst.es_n0, burst.level.c_str(),
                burst.record < 0 ? "no record"
                                 : (records_[burst.record].status & 0x40 ? "record with status bit 6"
                                                                         : "record without status bit 6"),
                burst.symbol_errors, burst.symbols_decided);
  }
  std::printf("records with status bit 6: %" PRIu64 ", victims with cancelled samples 0x%04x, with taps cleared "
              "at a retune 0x%04x\n",
              referenced, cancelled, retuned);
  if (!cancel_on_) {
    if (referenced || cancelled) error("the canceller worked with every CANCEL_CTRL.ENABLE clear");
    return;
  }
  if (scenario_.has("expect_reference_records")) {
    const std::string wanted = scenario_.text("expect_reference_records");
    const bool at_least = !wanted.empty() && wanted.back() == '+';
    const uint64_t count = std::stoull(wanted);
    if (at_least ? referenced < count : referenced != count)
      error("%" PRIu64 " records with status bit 6, expected %s", referenced, wanted.c_str());
  }
  // Victims the model must show cancelling, leaving alone, and clearing at a retune
  auto expect_channels = [&](const char *key, uint16_t seen, bool none) {
    if (!scenario_.has(key)) return;
    const uint16_t wanted = uint16_t(scenario_.integer(key));
    if (none ? (seen & wanted) != 0 : (seen & wanted) != wanted)
      error("%s 0x%04x, the model gives 0x%04x", key, wanted, seen);
  };
  expect_channels("expect_cancelled", cancelled, false);
  expect_channels("expect_uncancelled", cancelled, true);
  expect_channels("expect_retune_clears", retuned, false);
  expect_channels("expect_one_sided", one_sided, false);
  if (!cancelled && !scenario_.has("expect_uncancelled"))
    error("the model cancelled nothing on any victim, so the scenario does not reach the canceller");
}

void Testbench::write_records(const std::string &path) {
  FILE *file = std::fopen(path.c_str(), "w");
  if (!file) {
    error("cannot write %s", path.c_str());
    return;
  }
  for (const Record &record : records_) {
    std::fprintf(file, "record %d %u %d %d %d %d %d %d %d %d %d %d %d %" PRIu64 " %" PRIu64 " ", record.channel,
                 record.index, record.burst, record.length, record.frame_type, record.frame_sequence, record.status,
                 record.failed_codewords, record.corrected_bytes, record.payload_bytes, record.timing,
                 record.frequency, record.power[0], record.time_stamp - kStationTimeBase, record.header_cycle);
    for (uint8_t byte : record.payload) std::fprintf(file, "%02x", byte);
    std::fprintf(file, "\n");
  }
  for (int channel : scenario_.enabled) {
    std::fprintf(file, "events %d %" PRIu64 " %" PRIu64 " %" PRIu64 "\n", channel,
                 channel_events_[kFailedCodeword][channel], channel_events_[kErrataCodeword][channel],
                 channel_events_[kConflict][channel]);
  }
  for (const Burst &burst : scenario_.bursts)
    if (!burst.bits.empty())
      std::fprintf(file, "symbols %d %d %d\n", burst.id, burst.symbols_decided, burst.symbol_errors);
  std::fclose(file);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const std::string folder = plusarg(*context, "case", "");
  if (folder.empty()) {
    std::printf("FAIL: no +case=<folder>\n");
    return 1;
  }
  Testbench bench(*context, folder);
  bench.set_trace(plusarg(*context, "trace", "0") != "0");
  bench.set_stop(std::stoull(plusarg(*context, "stop", "0")));
  const int status = bench.run(plusarg(*context, "records", ""), plusarg(*context, "verdict", "1") != "0");
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  return status;
}
