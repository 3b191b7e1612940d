// Back-end testbench pieces: scenario, AXI memory, host rings
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace backend {

constexpr int kChannels = 16;
constexpr int kSlotBytes = 2048;
constexpr int kHeaderBytes = 32;
constexpr int kBeatBytes = 16;
constexpr int kMaxBeats = 17;
constexpr int kMaxOutstanding = 4;
constexpr int kCodewordData = 249;
constexpr int kParity = 6;
constexpr int kSamplesPerSymbol = 4;
constexpr int kAntennas = 2;
// Closest spacing of two samples of one channel that the boundary allows. A
// period of fewer channels is padded to it.
constexpr uint64_t kChannelSpacing = 160;
constexpr int kSampleWords = 3 * kAntennas;  // i, q and exponent of antennas A and B
constexpr uint32_t kRingRegion = 0x80000000u;
constexpr uint32_t kRingStride = 0x00080000u;
constexpr uint64_t kStationTimeBase = 0x5A00000000000000ull;

// Matched filter latency from an input valid to its output valid
// (Design specification, section Matched filter)
constexpr int kMatchedFilterLatency = 41;

// Event slots of the wrapper
enum Event {
  kSyncLock,
  kBurstStart,
  kRecordDone,
  kBusError,
  kFailedCodeword,
  kAbortedFrame,
  kOverrun,
  kRingFullDrop,
  kCandidateOverflow,
  kCrcFailure,
  kErrataCodeword,
  kConflict,
  kCancelSaturation,
  kEventCount
};
extern const char *const kEventNames[kEventCount];

// One burst of the scenario, signal or noise
struct Burst {
  int id = 0;
  int channel = 0;
  bool signal = false;
  int length = 0;
  int frame_type = 0;
  int sequence = 0;
  double centre0 = 0;  // matched-filter period label of symbol 0's centre
  int symbols = 0;
  double delay = 0;
  double offset_hz = 0;
  int injected = 0;  // byte errors put into the codewords, -1 when the parity is random
  std::string group;
  double es_n0 = 0;
  double drift_ppm = 0;     // symbol clock offset of the transmitter
  int expect_failed = 0;    // failed codeword mask the record must carry
  int expect_status = 0;    // 0 complete, 1 aborted, 2 overrun
  std::string check = "strict";
  std::vector<uint8_t> payload;
  std::vector<uint8_t> delivered;  // data the record must hold, where it differs from the payload

  // Outcome with erasure decoding enabled, from the reference decoder and the reliabilities sent
  bool erasure_known = false;
  int erasure_failed = 0;
  int erasure_corrected = 0;
  int erasure_status = 0;  // status bits 3 to 5
  std::vector<uint8_t> erasure_delivered;

  // Diversity outcome the record must carry, from the levels sent (Design specification, Two-antenna diversity)
  bool weights_known = false;
  int expect_mask = 0;
  char expect_shifted = '-';  // 'A', 'B' or '-' for either
  int shift_low = 0;
  int shift_high = 0;
  std::array<int, kAntennas> expect_power{-1, -1};  // -1: not checked

  // Timing steps of the model's symbols inside the frame after its header
  int slips = 0;
  int stuffs = 0;
  int wraps = 0;  // the timing estimate crossed the symbol boundary

  // Canceller scenarios: the frame's part (victim or source), its source's level in dB against the
  // victim's own 1e-2 point, the payload bits sent, and the model's payload symbols decided and wrong
  std::string role = "-";
  std::string level = "-";
  std::string bits;
  int symbols_decided = 0;
  int symbol_errors = 0;

  int record = -1;
  bool detected = false;

  double centre(int symbol) const { return centre0 + kSamplesPerSymbol * symbol * (1.0 + drift_ppm * 1e-6); }
};

// Periods in which the AXI slave holds AWREADY, WREADY and BVALID low
struct Hold {
  int first = 0;  // periods
  int last = 0;
};

// New antenna enables of one channel from a boundary period on
struct AntennaChange {
  int period = 0;
  int channel = 0;
  std::array<bool, kAntennas> enable{};
};

// Periods driven at a longer period than their samples need
struct Stretch {
  int first = 0;
  int last = 0;
  uint64_t cycles = 0;
};

// A register write the testbench makes ahead of the samples of a boundary period:
// enable (CHAN_ENABLE bit), phase_inc (PHASE_INC and its retune) or cancel_ctrl
// (CANCEL_CTRL enable and source)
struct SettingChange {
  int period = 0;
  int channel = 0;
  std::string kind;
  std::vector<long long> values;
};

struct Scenario {
  std::map<std::string, std::string> config;
  std::vector<int> ring_log2;
  std::vector<Stretch> stretches;
  std::vector<Hold> holds;
  std::vector<AntennaChange> antenna_changes;  // in period order
  std::vector<SettingChange> setting_changes;  // in period order
  std::vector<Burst> bursts;
  std::array<std::vector<int>, kChannels> by_channel;  // burst ids in air order

  int periods = 0;
  uint32_t enable = 0;
  std::array<uint32_t, kAntennas> antenna_enable{0xFFFF, 0};  // ANT_ENABLE fields at the start
  std::vector<int> enabled;                // enabled channels in increasing order
  std::vector<int16_t> samples;            // periods x enabled x kSampleWords

  bool load(const std::string &folder, std::string &error);
  bool has(const std::string &key) const { return config.count(key) != 0; }
  std::string text(const std::string &key) const;
  long long integer(const std::string &key) const;
  double real(const std::string &key) const;
  std::vector<long long> integers(const std::string &key) const;
};

// A record as the host finds it in its ring
struct Record {
  int channel = 0;
  uint16_t index = 0;
  uint64_t header_cycle = 0;  // header write response handshake
  uint64_t lock_cycle = 0;
  uint64_t found_cycle = 0;

  uint64_t time_stamp = 0;
  int length = 0;
  int frame_type = 0;
  int frame_sequence = 0;
  int channel_field = 0;  // byte 12 bits 3:0
  int antennas = 0;       // byte 12 bits 5:4, the antennas that take part
  int shift = 0;          // byte 10 bits 6:4
  int shifted = 0;        // byte 10 bit 7, 1 is B
  int status = 0;
  std::array<int, kAntennas> power{};
  int timing = 0;
  int frequency = 0;
  int corrected_bytes = 0;
  int failed_codewords = 0;
  int payload_bytes = 0;
  uint32_t sequence = 0;
  std::array<uint8_t, kHeaderBytes> header{};
  std::vector<uint8_t> payload;

  int burst = -1;
};

// Sparse host memory holding the ring slots
class Memory {
 public:
  uint8_t *slot(uint32_t slot_address);
  const uint8_t *find(uint32_t slot_address) const;

 private:
  std::unordered_map<uint32_t, std::array<uint8_t, kSlotBytes>> slots_;
};

// Ready and valid stalls of the AXI slave
struct Staller {
  double short_probability = 0;
  double long_probability = 0;
  int short_max = 16;
  int long_max = 1440;
  int remaining = 0;
  uint64_t stalled_cycles = 0;
  int longest = 0;

  bool stalled(std::mt19937_64 &rng);
};

struct AxiBurst {
  uint32_t address = 0;
  int beats = 0;
  int received = 0;
  int channel = 0;
  bool header = false;
  uint64_t address_cycle = 0;
  uint64_t respond_at = 0;
  bool complete = false;
};

}  // namespace backend
