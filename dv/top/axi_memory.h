// AXI4 write-only memory slave with its own protocol checks
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <unordered_map>
#include <vector>

#include "bench.h"

struct AxiBurst {
  uint64_t index = 0;  // count of address handshakes since the last reset
  uint32_t address = 0;
  int length = 0;  // AWLEN + 1
  bool error = false;
  uint64_t address_cycle = 0;
  uint64_t last_beat_cycle = 0;
  int beats = 0;
  uint64_t respond_at = 0;
};

// Random ready stalls: mostly short ones, now and then a long one
struct StallPattern {
  double probability = 0.0;
  double long_fraction = 0.0;
  int short_max = 8;
  int long_max = 1440;
};

class Staller {
 public:
  void set(const StallPattern &pattern) { pattern_ = pattern; }
  void clear() { remaining_ = 0; }
  // True when the channel may be ready in this cycle
  bool ready(std::mt19937_64 &rng);
  // A stall length to add before a response, 0 most of the time
  int draw(std::mt19937_64 &rng);

 private:
  StallPattern pattern_;
  int remaining_ = 0;
};

class AxiMemory : public Agent {
 public:
  static constexpr int kBeatBytes = 16;
  static constexpr int kMaxBeats = 17;
  static constexpr int kMaxOutstanding = 4;
  static constexpr uint32_t kSlotBytes = 2048;
  static constexpr int kDefaultLatency = 180;  // 500 ns at 360 MHz

  explicit AxiMemory(Bench &bench) : bench_(bench) {}

  // Response latency counted from the last data beat, in cycles
  void set_latency(int cycles) { latency_ = cycles; }
  void set_address_stalls(const StallPattern &pattern) { address_stall_.set(pattern); }
  void set_data_stalls(const StallPattern &pattern) { data_stall_.set(pattern); }
  void set_response_stalls(const StallPattern &pattern) { response_stall_.set(pattern); }
  // While frozen no response is raised, however long the bursts wait
  void freeze_responses(bool frozen) { frozen_ = frozen; }
  // Chosen bursts get SLVERR and their data is not stored
  void set_error_rule(std::function<bool(const AxiBurst &)> rule) { error_rule_ = std::move(rule); }

  // Called for every stored beat (address of the beat's first byte lane)
  using BeatObserver = std::function<void(uint32_t beat_address, const uint8_t *data, uint16_t strobe,
                                          const AxiBurst &burst)>;
  void set_beat_observer(BeatObserver observer) { beat_observer_ = std::move(observer); }
  using ResponseObserver = std::function<void(const AxiBurst &burst, int bresp)>;
  void set_response_observer(ResponseObserver observer) { response_observer_ = std::move(observer); }

  // Host side access, byte addressed. Memory never written reads as a fixed
  // pseudo-random pattern, so nothing left over looks like a valid record.
  uint8_t read8(uint64_t address) const;
  void write8(uint64_t address, uint8_t value);
  uint32_t read32(uint64_t address) const;
  void write32(uint64_t address, uint32_t value);
  uint64_t read64(uint64_t address) const;
  std::vector<uint8_t> read_bytes(uint64_t address, size_t count) const;

  // Statistics
  uint64_t bursts() const { return burst_count_; }
  uint64_t beats() const { return beat_count_; }
  uint64_t error_responses() const { return error_count_; }
  int max_outstanding() const { return max_outstanding_seen_; }
  uint64_t max_response_wait() const { return max_response_wait_; }
  int outstanding() const { return int(outstanding_.size()); }

  void drive(Bench &bench) override;
  void sample(Bench &bench) override;

 private:
  static constexpr uint64_t kPageBytes = 4096;
  using Page = std::array<uint8_t, kPageBytes>;

  Page &page(uint64_t address);
  static uint8_t background(uint64_t address);
  void clear_state();
  void sample_address(Bench &bench);
  void sample_data(Bench &bench);
  void sample_response(Bench &bench);

  Bench &bench_;
  std::unordered_map<uint64_t, Page> pages_;
  int latency_ = kDefaultLatency;
  Staller address_stall_;
  Staller data_stall_;
  Staller response_stall_;
  std::function<bool(const AxiBurst &)> error_rule_;
  BeatObserver beat_observer_;
  ResponseObserver response_observer_;

  // Bursts from their address handshake to their response, in order
  std::deque<AxiBurst> outstanding_;
  size_t data_burst_ = 0;  // position in outstanding_ of the burst taking data
  uint64_t next_index_ = 0;

  // Driven values of this cycle
  bool awready_ = false;
  bool wready_ = false;
  bool bvalid_ = false;
  bool response_stalled_ = false;
  uint64_t response_ready_at_ = 0;
  bool frozen_ = false;

  // Held payloads for the stability checks
  bool aw_waiting_ = false;
  uint32_t aw_address_ = 0;
  uint32_t aw_length_ = 0;
  uint32_t aw_attributes_ = 0;
  bool w_waiting_ = false;
  uint32_t w_data_[4] = {};
  uint32_t w_strobe_ = 0;
  bool w_last_ = false;

  uint64_t burst_count_ = 0;
  uint64_t beat_count_ = 0;
  uint64_t error_count_ = 0;
  int max_outstanding_seen_ = 0;
  uint64_t max_response_wait_ = 0;
};
