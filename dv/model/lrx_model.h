// Bit-true transaction model of the lappet-rx receive chain
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "lrx_tables.h"

namespace lrx {

// Fixed numbers
inline constexpr int NUM_CHANNELS = 16;
inline constexpr int ADC_MIN_SPACING = 14;
inline constexpr int CIC_STAGES = 5;
inline constexpr int CIC_DECIM = 150;
inline constexpr int CF_TAPS = 96;
inline constexpr int CF_DECIM = 4;
inline constexpr int CF_BLOCK = 16;
inline constexpr int MF_TAPS = 33;
inline constexpr int MF_LATENCY = 41;
inline constexpr int SAMPLES_PER_SYMBOL = 4;
inline constexpr int SYNC_LEN = 16;
inline constexpr int RAMP_LEN = 4;
inline constexpr int HEADER_BITS = 40;
inline constexpr int MAX_FRAME_BYTES = 2000;
inline constexpr int RS_N = 255;
inline constexpr int RS_K = 249;
inline constexpr int RS_PARITY = 6;
inline constexpr int RS_T = 3;
inline constexpr int ERASURE_MAX = 5;
inline constexpr int CORRECTIONS_MAX = RS_PARITY - 1;
inline constexpr int REL_MAX = 15;
inline constexpr int MARGIN_STEP_LOG2 = 8;
inline constexpr int SLOT_BYTES = 2048;
inline constexpr int RECORD_HEADER_BYTES = 32;

// Antennas, lane 0 is antenna A and lane 1 antenna B
inline constexpr int NUM_ANTENNAS = 2;
inline constexpr int ANTENNA_A = 0;
inline constexpr int ANTENNA_B = 1;
inline constexpr int WEIGHT_CAP = 7;
inline constexpr int FLOOR_MIN = 256;
inline constexpr int FLOOR_WARMUP = 128;

// Diversity weights of a burst (Design specification, Two-antenna diversity)
struct Weights {
  int mask = 1;      // bit a set: antenna a takes part
  int shifted = 0;   // antenna that gets the shift
  int shift = 0;     // 0 to WEIGHT_CAP
  bool operator==(const Weights& other) const {
    return mask == other.mask && shifted == other.shifted && shift == other.shift;
  }
  bool operator!=(const Weights& other) const { return !(*this == other); }
  // Right shift of antenna a's contribution, or -1 when it does not take part
  int shift_of(int antenna) const {
    if (!((mask >> antenna) & 1)) return -1;
    return antenna == shifted ? shift : 0;
  }
};

// Weights of a burst from the two floors before the firing sample's update
Weights decide_weights(const std::array<bool, NUM_ANTENNAS>& warm, const std::array<int, NUM_ANTENNAS>& floor,
                       const std::array<bool, NUM_ANTENNAS>& above);

// Channel filter output shift
inline constexpr int CF_SHIFT = 20;

// Unit boundaries
struct AdcWord {
  uint64_t cycle = 0;
  int32_t i = 0;  // antenna A
  int32_t q = 0;
  int32_t b_i = 0;  // antenna B
  int32_t b_q = 0;
};

// One antenna's complex value with its exponent
struct Lane {
  int exponent = 0;
  int32_t i = 0;
  int32_t q = 0;
};

struct TunerToken {
  int channel = 0;
  bool enable = false;
  bool restart = false;
  std::array<int32_t, NUM_ANTENNAS> i{};
  std::array<int32_t, NUM_ANTENNAS> q{};
};

struct CicToken {
  int channel = 0;
  bool restart = false;
  std::array<int32_t, NUM_ANTENNAS> i{};
  std::array<int32_t, NUM_ANTENNAS> q{};
};

struct CfSample {
  int channel = 0;
  int period = 0;
  std::array<Lane, NUM_ANTENNAS> lane{};
  uint64_t cycle = 0;  // the cycle the front end emits it (set by Frontend)
};

struct MfSample {
  int channel = 0;
  int period = 0;
  std::array<Lane, NUM_ANTENNAS> lane{};
};

struct BurstStart {
  int channel = 0;
  int period = 0;
  Weights weights;
};

struct Symbol {
  int channel = 0;
  bool burst_start = false;
  int period = 0;
  std::array<Lane, NUM_ANTENNAS> lane{};
  int timing = 0;
  std::array<int, NUM_ANTENNAS> power{};
  Weights weights;
  int slip = 0;          // net stuffs less slips since the burst start, -128 to 127
  int ready = 0;         // period in which the canceller may use the symbol
  bool replay = false;   // delivered before its use, from the acquisition's replay
  bool squelch = false;  // squelch state at the symbol's last support sample
};

struct Decision {
  int channel = 0;
  bool burst_start = false;
  int period = 0;
  int bits = 0;
  int margin = 0;          // distance to the nearer sector edge, 256 angle units a step, 0 to 15
  bool margin_up = false;  // the nearer edge is the one towards sector + 1
  int diff_phase = 0;
  int frequency = 0;
  int timing = 0;
  std::array<int, NUM_ANTENNAS> power{};
  Weights weights;
};

struct FrameHeader {
  uint64_t time_stamp = 0;
  int length = 0;
  int frame_type = 0;
  int frame_sequence = 0;
  int timing = 0;
  int frequency = 0;
  std::array<int, NUM_ANTENNAS> power{};
  Weights weights;
  bool reference = false;  // record status bit 6
};

enum class FrameKind { Open, Bits, Abort };

struct FrameToken {
  FrameKind kind = FrameKind::Bits;
  int channel = 0;
  int bit_count = 0;
  int bits = 0;
  std::array<int, 3> reliability{};  // reliability[k] of bits[k], zero for unused bits
  bool last = false;
  FrameHeader header;
};

struct RsJob {
  int channel = 0;
  int half = 0;
  bool final_codeword = false;
  int length = 0;
  std::array<uint8_t, RS_PARITY> syndrome{};
  bool erasure_enable = false;
  int erasure_count = 0;
  std::array<uint8_t, ERASURE_MAX> erasure_position{};  // byte indices in list order, unused zero
};

struct RsResult {
  int channel = 0;
  int half = 0;
  bool final_codeword = false;
  bool failed = false;
  bool errata = false;    // corrected by the errata decode
  bool conflict = false;  // failed because the two decodes disagree
  int count = 0;
  std::array<uint8_t, CORRECTIONS_MAX> position{};  // byte indices, increasing degree index
  std::array<uint8_t, CORRECTIONS_MAX> value{};
};

enum class RecordKind { Open, Data, Close };
enum CloseStatus { STATUS_OK = 0, STATUS_ABORTED = 1, STATUS_OVERRUN = 2 };

struct RecordToken {
  RecordKind kind = RecordKind::Data;
  int channel = 0;
  int offset = 0;
  bool burst_first = false;
  bool burst_last = false;
  bool final_codeword = false;
  uint16_t strobe = 0;
  std::array<uint8_t, 16> data{};
  int status = STATUS_OK;
  int corrected_bytes = 0;
  int failed_codewords = 0;
  bool errata_corrected = false;
  bool conflict = false;
  FrameHeader header;
};

// A record as it lands in host memory
struct Record {
  int channel = 0;
  int ring_index = 0;
  std::vector<uint8_t> bytes;  // 32-byte header, then the payload bytes written
};

// Counter events per channel, named as the counters
struct Counters {
  std::array<uint64_t, NUM_CHANNELS> bursts{};
  std::array<uint64_t, NUM_CHANNELS> locks{};
  std::array<uint64_t, NUM_CHANNELS> records{};
  std::array<uint64_t, NUM_CHANNELS> crc_fail{};
  std::array<uint64_t, NUM_CHANNELS> cand_overflow{};
  std::array<uint64_t, NUM_CHANNELS> ring_full{};
  std::array<uint64_t, NUM_CHANNELS> overrun{};
  std::array<uint64_t, NUM_CHANNELS> aborted{};
  std::array<uint64_t, NUM_CHANNELS> failed_cw{};
  std::array<uint64_t, NUM_CHANNELS> errata_cw{};
  std::array<uint64_t, NUM_CHANNELS> conflict{};
  std::array<uint64_t, NUM_CHANNELS> bus_error{};
  uint64_t input_overrun = 0;
};

// Helpers
int64_t wrap_signed(int64_t value, int width);
int signed_width(int64_t value);
int64_t round_shift(int64_t value, int shift);  // (value + 2**(shift-1)) >>> shift, plain for shift 0

// Angle of the shared CORDIC for 18-bit inputs, full turn = 65536, range [-32768, 32768)
int cordic_angle(int64_t x, int64_t y);

// Galois field and Reed-Solomon
namespace gf {
uint8_t mul(uint8_t a, uint8_t b);
uint8_t inv(uint8_t a);
uint8_t pow_alpha(int power);  // alpha**power, any integer power
}  // namespace gf

std::array<uint8_t, RS_PARITY> rs_syndromes(const uint8_t* codeword, int length);
// Syndromes kept as a check by the errata decode, M(n)
int check_syndromes(int length);
RsResult rs_decode(const RsJob& job);

// The two decodes of a job before the selection, for the tests
struct RsDecodeDetail {
  bool zero = false;             // all syndromes zero
  bool plain_ok = false;         // errors-only success
  std::vector<int> plain_roots;  // degree indices
  bool errata_run = false;
  int erasures = 0;              // f
  int errata_length = 0;         // L
  bool errata_ok = false;
  std::vector<int> errata_roots;
};
RsResult rs_decode(const RsJob& job, RsDecodeDetail& detail);
std::vector<uint8_t> rs_encode(const std::vector<uint8_t>& data);  // data then parity

// Frame format
uint16_t crc16(const uint8_t* data, int length);
int scrambler_seed(int frame_type, int frame_sequence);
std::vector<int> codeword_lengths(int length);
int coded_length(int length);

// Front end
struct FrontendConfig {
  uint16_t enable = 0;
  std::array<uint16_t, NUM_ANTENNAS> antenna_enable{0xFFFF, 0};  // ANT_ENABLE fields, ANDed with enable
  std::array<uint32_t, NUM_CHANNELS> phase_increment{};
};

class Tuner {
 public:
  // Returns false when the word is dropped by the input check
  bool accept(const AdcWord& word);
  void mix(const AdcWord& word, const FrontendConfig& config, std::array<TunerToken, NUM_CHANNELS>& out);
  void reset();

 private:
  bool any_accepted_ = false;
  uint64_t last_cycle_ = 0;
  std::array<uint32_t, NUM_CHANNELS> phase_{};
  std::array<bool, NUM_CHANNELS> enabled_{};
};

class Cic {
 public:
  // One word of sixteen tuner tokens; returns true on a decimation word, with the outputs appended
  bool push(const std::array<TunerToken, NUM_CHANNELS>& tokens, std::vector<CicToken>& out);
  void reset();

 private:
  using Stages = std::array<std::array<int64_t, CIC_STAGES>, NUM_CHANNELS>;
  uint64_t word_ = 0;
  std::array<Stages, NUM_ANTENNAS> integ_i_{}, integ_q_{};
  std::array<Stages, NUM_ANTENNAS> comb_i_{}, comb_q_{};
  std::array<bool, NUM_CHANNELS> fresh_{};
};

class ChannelFilter {
 public:
  ChannelFilter() { reset(); }
  // One CIC burst (the outputs of one decimation word, increasing channel order)
  void push_burst(const std::vector<CicToken>& burst, std::vector<CfSample>& out);
  void reset();

 private:
  struct LaneState {
    std::array<int32_t, CF_TAPS> hist_i{}, hist_q{};
    std::array<int32_t, CF_BLOCK> dline_i{}, dline_q{};
    int exp = 0;
    int32_t bmax = 0, bmin = 0;
  };
  struct State {
    std::array<LaneState, NUM_ANTENNAS> lane;
    int wptr = 0, fill = 0, dfill = 0;
  };
  uint64_t burst_ = 0;
  std::array<State, NUM_CHANNELS> state_;
};

class Frontend {
 public:
  FrontendConfig config;
  void push(const AdcWord& word, std::vector<CfSample>& out);
  void reset();
  uint64_t input_overruns = 0;

 private:
  Tuner tuner_;
  Cic cic_;
  ChannelFilter filter_;
  std::array<TunerToken, NUM_CHANNELS> tokens_{};
  std::vector<CicToken> burst_;
};

// Burst detector
struct BurstDetectConfig {
  int ramp_delta = 0x4C0;
  int squelch_open = 0x1000;
  int squelch_close = 0xE00;
  int squelch_hang = 16;
  int bridge_time = 256;
  int noise_shift = 8;
  std::array<uint16_t, NUM_ANTENNAS> antenna_enable{0xFFFF, 0};  // effective enables per channel
};

int log_power(int32_t i, int32_t q, int exponent);

// The burst detector's figures of one sample, for the tests
struct BurstObservation {
  int channel = 0;
  // per antenna
  std::array<bool, NUM_ANTENNAS> enable{};  // effective enable at the sample
  std::array<int, NUM_ANTENNAS> power{};       // p
  std::array<int, NUM_ANTENNAS> short_term{};  // s
  std::array<int, NUM_ANTENNAS> floor{};       // N before the sample
  std::array<uint32_t, NUM_ANTENNAS> noise{};  // accumulator after the sample
  std::array<int, NUM_ANTENNAS> count{};       // n before the sample
  std::array<bool, NUM_ANTENNAS> warm{};
  std::array<bool, NUM_ANTENNAS> above{};
  std::array<bool, NUM_ANTENNAS> low{};
  std::array<bool, NUM_ANTENNAS> valid{};      // floor valid for the weights
  // per channel
  bool warm_any = false;
  bool above_any = false;
  bool low_all = false;
  bool squelch = false;  // after the sample
  bool armed = false;    // after the sample
  int calm = 0;          // after the sample
  bool fire = false;
  bool wait = false;          // ramp held back for a due header check
  bool rise_at_open = false;  // ramp on an arming from outside the frame, with the frame open
  Weights weights;            // at a fire
};

class BurstDetect {
 public:
  BurstDetectConfig config;
  BurstObservation last;
  BurstDetect() { reset(); }
  // frame_open and header_due are the frame sync's levels for the sample's channel, before its symbols
  bool push(const MfSample& sample, bool frame_open, bool header_due, BurstStart& start);
  // The frame sync's level went high between two samples of the channel
  void frame_open_seen(int channel) { state_[channel].frame_seen = true; }
  // A release ends a frame when the channel's frame was open at its last sample or since
  void release(int channel) {
    state_[channel].release_frame = state_[channel].release_frame || state_[channel].frame_seen;
    state_[channel].release_pending = true;
  }
  void clear_channel(int channel) { state_[channel] = State{}; }
  // New effective antenna enables: a low enable clears that antenna's floor state
  void set_antenna_enable(const std::array<uint16_t, NUM_ANTENNAS>& enable);
  bool squelch_open(int channel) const { return state_[channel].squelch; }
  int noise_floor(int channel, int antenna = ANTENNA_A) const {
    return int(state_[channel].antenna[antenna].noise >> 16);
  }
  void reset();

 private:
  struct AntennaState {
    std::array<int, 3> history{};
    uint32_t noise = 0;
    int count = 0;
  };
  struct State {
    std::array<AntennaState, NUM_ANTENNAS> antenna;
    bool squelch = false;
    int below = 0;
    int quiet = 0;
    bool armed = false;
    bool bridged = false;  // armed while the frame was open
    int calm = 0;
    bool after_frame = false;
    bool frame_seen = false;
    bool release_frame = false;
    bool release_pending = false;
  };
  std::array<State, NUM_CHANNELS> state_;
};

// Detector
inline constexpr int ROTOR_ENTRIES = 64;
int unwrap_estimate(int previous, int raw);
// Sector, margin and side of a corrected angle
struct SectorDecision {
  int sector = 0;
  int margin = 0;
  bool up = false;
  int distance = 0;  // e, 0 to 4096
};
SectorDecision decide_sector(int corrected);
// Gray bit that flips across the nearer edge of a symbol in final sector `sector`
int weak_gray_bit(int sector, bool up);
int rotor_cos(int index);
int rotor_sin(int index);

class Detector {
 public:
  Detector() { reset(); }
  Decision push(const Symbol& symbol);
  void clear_channel(int channel) { state_[channel] = State{}; }
  void reset();

 private:
  struct State {
    std::array<Lane, NUM_ANTENNAS> previous{};
    bool stored = false;
    std::array<uint8_t, 32> history{};
    int pos = 0, fill = 0;
    int sx = 0, sy = 0;
    int fprev = 0;
  };
  std::array<State, NUM_CHANNELS> state_;
};

// Timing unit
class Timing {
 public:
  Timing() { reset(); }
  // One matched filter sample; symbols that become ready are appended. squelch is the burst
  // detector's state as the channel's previous sample left it
  void push(const MfSample& sample, std::vector<Symbol>& out, bool squelch = false);
  // Burst start event of the channel's latest sample, applied at its next sample
  void burst_start(const BurstStart& start);
  void clear_channel(int channel);
  void reset();
  // Acquisition figures of the latest acquisition, for the tests
  struct Acquisition {
    int64_t re = 0, im = 0;  // the combined 49-bit sums
    std::array<int64_t, NUM_ANTENNAS> re_antenna{}, im_antenna{};
    int timing = 0;
    int start_period = 0;
    Weights weights;
  };
  const Acquisition& last_acquisition(int channel) const { return state_[channel].acquisition; }
  // From a burst start until its acquisition point, as the channel's newest sample left it
  bool acquiring(int channel) const { return state_[channel].pending || state_[channel].acquire; }

 private:
  using Entry = std::array<Lane, NUM_ANTENNAS>;
  struct State {
    std::array<Entry, 128> buffer{};
    std::array<bool, 128> squelch{};
    bool written = false;
    int64_t newest = 0;  // unwrapped period of the newest sample
    int fill = 0;
    std::array<int64_t, NUM_ANTENNAS> re{}, im{};
    bool acquire = false;
    int count = 0;
    bool pending = false;
    int start_period = 0;
    Weights start_weights;                 // of the latest burst start
    int64_t start_abs = 0;
    bool run = false;
    bool estimating = false;
    int64_t acquired = 0;                  // P0 + 96, unwrapped
    std::array<int, 256> estimate{};       // sliding estimates by unwrapped period mod 256
    bool resolved = false;                 // the next symbol's position is final
    int64_t base = 0;
    int mu = 0;
    int timing = 0;
    Weights weights;                       // of the running burst
    std::array<int, NUM_ANTENNAS> average{};  // running log power, 4 fraction bits
    bool first = false;
    int64_t previous_base = 0;
    int slip = 0;
    Acquisition acquisition;
  };
  Symbol interpolate(State& st);
  std::array<State, NUM_CHANNELS> state_;
};

int timing_from_sums(int64_t re, int64_t im);
// The same for sums combined with a burst's weights, normalized as 49-bit values
void combine_sums(const std::array<int64_t, NUM_ANTENNAS>& re, const std::array<int64_t, NUM_ANTENNAS>& im,
                  const Weights& weights, int64_t& re_combined, int64_t& im_combined);
int timing_from_combined(int64_t re, int64_t im);
// Running log power of one antenna: v after a symbol of log power p
int running_power_step(int average, int p, bool burst_start);
// The detector's combined differential product of the antennas in the mask
void combine_products(const std::array<Lane, NUM_ANTENNAS>& symbol, const std::array<Lane, NUM_ANTENNAS>& reference,
                      const Weights& weights, int64_t& zi, int64_t& zq);
void lagrange_weights(int mu, std::array<int64_t, 4>& h);

// Matched filter
class MatchedFilter {
 public:
  MatchedFilter() { reset(); }
  MfSample push(const CfSample& sample);
  // A rising enable empties the channel's history
  void clear_channel(int channel) { state_[channel].fill = 0; }
  void reset();

 private:
  struct State {
    std::array<std::array<Lane, 64>, NUM_ANTENNAS> history{};
    int wptr = 0;
    int fill = 0;
  };
  std::array<State, NUM_CHANNELS> state_;
};

// Frame sync
inline constexpr int CANDIDATE_QUEUE = 4;
inline constexpr int HEADER_SYMBOLS = 14;
inline constexpr int WEAKEST = 4;

struct FrameSyncEvents {
  bool lock = false;
  bool crc_failure = false;
  bool candidate_overflow = false;
  bool aborted = false;
  bool release = false;
};

// Header decision of one candidate, header bit 0 (first on air) in bit 39
struct HeaderDecision {
  uint64_t decided = 0;       // H
  uint64_t header = 0;        // the chosen header when crc_pass
  int payload = 0;            // b1 b2 of symbol 13
  uint16_t syndrome = 0;      // S(H)
  int eligible = 0;           // bit j set: symbol j eligible
  std::array<int, HEADER_SYMBOLS> flip_bit{};  // x[j]
  std::array<int, HEADER_SYMBOLS> distance{};  // e[j], to the nearer edge
  std::array<bool, HEADER_SYMBOLS> up{};       // up[j]
  std::array<int, HEADER_SYMBOLS> sector{};    // sector[j]
  std::array<int, WEAKEST> weakest{};          // weakest first
  int passing = 0;            // passing patterns
  int flips = 0;              // symbols flipped in the chosen header
  bool strong = false;        // the candidate may pass through a second choice
  bool crc_pass = false;
  bool good = false;          // crc_pass and a length of 1 to 2000
};

int fine_phase(int diff_phase);
int sync_direction(int phase);
int sync_frequency(const std::array<int, SYNC_LEN>& phases);
uint16_t header_syndrome(uint64_t header);
// A candidate is strong when m >= 16 * 384 * 384, |C| of 12 of 16 terms
constexpr int64_t STRONG_MAGNITUDE = 16 * 384 * 384;

HeaderDecision decide_header(const std::array<int, HEADER_SYMBOLS>& phases, int f_frame, bool strong);
int sector_error(int angle, int frequency);

class FrameSync {
 public:
  int sync_threshold = 0xC0;
  int search_length = 0x40;
  FrameSync() { reset(); }
  // Station time of each matched filter period, written when the period changes
  void station_time(int period, uint64_t time);
  uint64_t ring_entry(int period) const { return ring_[period & 255]; }
  // referenced is the canceller's flag of the decision's period less SYNC_LEN
  void push(const Decision& decision, std::vector<FrameToken>& out, FrameSyncEvents& events,
            bool referenced = false);
  // Victims of the canceller, whose time stamps are read CANCEL_DELAY periods earlier
  uint16_t delayed = 0;
  // A channel disable: an open frame is aborted
  void disable_channel(int channel, std::vector<FrameToken>& out, FrameSyncEvents& events);
  bool frame_open(int channel) const { return state_[channel].mode == Mode::Open; }
  bool frame_active(int channel) const { return state_[channel].mode != Mode::Idle; }
  // A header check is due on one of the channel's next two decisions
  bool header_due(int channel) const { return state_[channel].header_due; }
  void reset();
  // Figures of the latest decision, for the tests
  int last_cx = 0, last_cy = 0;
  int64_t last_magnitude = 0;
  int last_f_frame = 0;
  bool last_checked = false;
  HeaderDecision last_header;

 private:
  enum class Mode { Idle, Search, Open };
  struct Candidate {
    int check = 0;
    int f_frame = 0;
    bool strong = false;
    int period = 0;
    int timing = 0;
    std::array<int, NUM_ANTENNAS> power{};
    Weights weights;
    bool reference = false;  // all SYNC_LEN sync symbols referenced
  };
  struct State {
    std::array<uint16_t, SYNC_LEN - 1> phase{};
    int fill = 0;
    int counter = 0;
    std::deque<Candidate> queue;
    Mode mode = Mode::Idle;
    int search = 0;
    bool search_from_start = false;
    int f_frame = 0;
    int remaining = 0;
    int referenced = 0;  // consecutive referenced decisions, saturating at SYNC_LEN
    bool header_due = false;
  };
  std::array<State, NUM_CHANNELS> state_;
  std::array<uint64_t, 256> ring_{};
  int last_ring_period_ = -1;
};

int sync_cos(int index);
int sync_sin(int index);

// Payload unit with its RS decoder, transaction level: every codeword is decoded and
// drained as soon as its last byte is written
struct PayloadEvents {
  bool overrun = false;
  int failed_codewords = 0;
  int errata_codewords = 0;
  int conflict_codewords = 0;
};

// ERASURE_CTRL: ENABLE in bit 0, THRESHOLD in bits 7:4, MAX in bits 10:8
struct ErasureConfig {
  bool enable = false;
  int threshold = 2;
  int max = 4;
  // A written MAX of 0 is stored as 1 and one above 5 as 5
  static ErasureConfig from_register(uint32_t value);
  uint32_t to_register() const;
};

// One erasure candidate, byte index and reliability
struct ErasureCandidate {
  int index = 0;
  int reliability = 0;
};

// Inserts a completed byte into a candidate list of at most `max` entries
void insert_candidate(std::vector<ErasureCandidate>& list, const ErasureCandidate& byte, int threshold, int max);

class Payload {
 public:
  Payload() { reset(); }
  // The register value, sampled by each channel at FRAME_OPEN
  ErasureConfig erasure;
  void push(const FrameToken& token, std::vector<RecordToken>& out, PayloadEvents& events);
  void reset();
  // RS jobs and results in decode order, for the tests
  std::vector<RsJob> jobs;
  std::vector<RsResult> results;
  bool keep_jobs = false;

 private:
  struct State {
    bool active = false;
    FrameHeader header;
    int scrambler = 0;
    int partial = 0, partial_bits = 0;
    int byte_index = 0;
    int codeword = 0;
    int data_bytes = 0;
    int remaining = 0;
    int half = 0;
    std::array<uint8_t, RS_PARITY> syndrome{};
    std::array<uint8_t, RS_K> buffer{};
    int corrected = 0;
    int failed = 0;
    bool errata = false;
    bool conflict = false;
    ErasureConfig erasure;  // the frame's setting
    int byte_reliability = REL_MAX;
    std::vector<ErasureCandidate> candidates;
  };
  void finish_codeword(State& st, int channel, std::vector<RecordToken>& out, PayloadEvents& events);
  std::array<State, NUM_CHANNELS> state_;
};

// DMA, transaction level: the host memory contents of every completed record
struct DmaConfig {
  bool enable = true;
  std::array<int, NUM_CHANNELS> ring_log2_slots{};
  // The host frees every slot as soon as its record completes
  bool auto_free = true;
};

class Dma {
 public:
  DmaConfig config;
  Dma() { reset(); }
  // Returns true when a record completed, with it in `record`
  bool push(const RecordToken& token, Record& record, bool& ring_full_drop);
  void set_free_index(int channel, int index) { state_[channel].free = index & 0xFFFF; }
  // The number of the channel's last record, for tests of the wrap
  void set_last_sequence(int channel, uint32_t sequence) { state_[channel].sequence = sequence; }
  int alloc_index(int channel) const { return state_[channel].alloc; }
  int done_index(int channel) const { return state_[channel].done; }
  // DMA disable: open records close as aborted and complete
  void disable(std::vector<Record>& records);
  void reset();

 private:
  struct State {
    int alloc = 0, done = 0, free = 0;
    uint32_t sequence = 0;
    bool open = false;
    bool dropping = false;
    int ring_index = 0;
    FrameHeader header;
    std::vector<uint8_t> slot;
    int payload_bytes = 0;
  };
  Record complete(int channel, State& st, int status, int corrected, int failed, bool errata = false,
                  bool conflict = false);
  std::array<State, NUM_CHANNELS> state_;
};

// Interference canceller (Design specification, Adjacent-channel interference canceller)
inline constexpr int CANCEL_TAPS = 48;          // N
inline constexpr int CANCEL_LEAD = 40;          // J0
inline constexpr int CANCEL_DELAY = 48;         // D, a multiple of CF_BLOCK
inline constexpr int CANCEL_SLOTS = 16;
inline constexpr int CANCEL_READY_LAG = 4;
inline constexpr int CANCEL_REPLAY_WAIT = 8;    // K
inline constexpr int CANCEL_TAP_W = 32;
inline constexpr int CANCEL_TAP_FRAC = 36;
inline constexpr int CANCEL_LEAK_GUARD = 8;
inline constexpr int CANCEL_NORM_UP = 6;
inline constexpr int CANCEL_RISE_DELTA = 768;
inline constexpr int CANCEL_RISE_HOLD = 80;
inline constexpr int CANCEL_RISE_WARMUP = 64;
constexpr int CANCEL_ACQUIRE_HOLD = 16;
constexpr int CANCEL_RING_AGE = 64;
inline constexpr int CANCEL_STEP_W = 5;
inline constexpr int CANCEL_DELAY_ENTRIES = 64;
inline constexpr int CANCEL_PHASE_STEP = CIC_DECIM * CF_DECIM;  // tuner phase words a period
static_assert(CANCEL_DELAY % CF_BLOCK == 0 && CANCEL_DELAY <= CANCEL_DELAY_ENTRIES, "canceller delay");

// Tuner sine S(m), m in 0 to 4095 (Design specification, Front end)
int tuner_sine(int m);

struct CancelConfig {
  uint16_t enable = 0;                        // CANCEL_CTRL.ENABLE bits, taken at each channel's rising enable
  std::array<int, NUM_CHANNELS> source{};     // CANCEL_CTRL.SOURCE
  int step_fast = 4;                          // CANCEL_STEP.FAST
  int step_slow = 10;                         // CANCEL_STEP.SLOW
  std::array<uint32_t, NUM_CHANNELS> phase_increment{};  // PHASE_INC
};

// Figures of one victim compute, for the tests
struct CancelObservation {
  bool computed = false;
  int channel = 0;
  int out_period = 0;
  std::array<bool, NUM_ANTENNAS> cancelled{};
  int usable = 0;
  int replayed = 0;
  bool slow = false;
  bool rise = false;
  bool cleared = false;
  int clear_cause = 0;  // bit 0 enable, bit 1 retune, bit 2 source burst start, bit 3 pairing not active
  bool saturated = false;
  bool referenced = false;
};

class Canceller {
 public:
  CancelConfig config;
  Canceller() { reset(); }
  // CHAN_ENABLE; a rising bit latches the channel's CANCEL_CTRL and clears its state
  void set_enable(uint16_t enable);
  // A write to the phase increment of `channel`
  void retune(int channel);
  // One sample at the channel-filter boundary; the flags are the burst detector's squelch and
  // the frame sync's searching or open state of every channel
  CfSample push(const CfSample& sample, uint16_t acquiring, uint16_t frame_active);
  // One symbol token that the detector accepts
  void push_symbol(const Symbol& symbol);
  // Whether the channel's output of the period was referenced, kept for 256 periods
  bool reference(int channel, int period) const { return (reference_[period & 255] >> channel) & 1; }
  uint16_t victims() const;
  // The output a victim's latest compute stored for its next period
  const std::array<Lane, NUM_ANTENNAS>& stored_output(int channel) const { return channel_[channel].output; }
  uint16_t saturated = 0;  // CANCEL_STATUS.SATURATED
  CancelObservation last;
  void reset();

 private:
  struct Tap {
    int64_t re = 0, im = 0;
  };
  struct RingEntry {
    bool written = false;
    int position = 0;  // q
    int ready = 0;
    bool replay = false;
    bool squelch = false;
    std::array<Lane, NUM_ANTENNAS> lane{};
  };
  struct Channel {
    bool enabled = false;
    bool victim = false;
    int source = 0;
    std::array<RingEntry, CANCEL_SLOTS> ring{};
    bool start_toggle = false;
    int start_ready = 0;
    // victim state
    std::array<std::array<Lane, NUM_ANTENNAS>, CANCEL_DELAY_ENTRIES> delay{};
    std::array<bool, CANCEL_DELAY_ENTRIES> delay_written{};
    std::array<std::array<Tap, CANCEL_TAPS>, NUM_ANTENNAS> taps{};
    uint32_t phi = 0;
    bool stored = false;
    std::array<Lane, NUM_ANTENNAS> output{};
    bool output_referenced = false;
    bool computed = false;  // a compute since the enable
    std::array<bool, NUM_ANTENNAS> block_cancelled{};
    std::array<int, NUM_ANTENNAS> rise_short{}, rise_slow{};
    int count = 0;
    int hold = 0;
    int acquire_hold = 0;
    bool retune_pending = false;
    bool applied_toggle = false;
    int age = 0;  // the channel's samples since its last token
  };
  void enable_channel(int channel);
  void compute(Channel& victim, int channel, int period, uint16_t acquiring, uint16_t frame_active);
  std::array<Channel, NUM_CHANNELS> channel_;
  std::array<uint16_t, 256> reference_{};
};

// Back end chain from the channel-filter boundary to the records
struct BackendConfig {
  uint16_t enable = 0xFFFF;
  // ANT_ENABLE fields; the back end hands the burst detector the effective enables in place of burst.antenna_enable
  std::array<uint16_t, NUM_ANTENNAS> antenna_enable{0xFFFF, 0};
  BurstDetectConfig burst;
  int sync_threshold = 0xC0;
  int search_length = 0x40;
  ErasureConfig erasure;
  DmaConfig dma;
  // The station clock of the tests counts cycles: station time = cycle + station_time_base
  uint64_t station_time_base = 0;
  CancelConfig cancel;
};

// One victim compute of the canceller with the output it stored
struct CancelCompute {
  uint64_t cycle = 0;
  CancelObservation observation;
  std::array<Lane, NUM_ANTENNAS> output{};
};

// A sample at the canceller's input with the flags it saw
struct CancelInput {
  CfSample sample;
  uint16_t acquiring = 0;
  uint16_t frame_active = 0;
};

// Everything the chain produced, in production order
struct Trace {
  bool keep = false;
  std::vector<MfSample> mf;
  std::vector<BurstObservation> detector;
  std::vector<BurstStart> bursts;
  std::vector<uint64_t> burst_samples;  // the channel's sample count at each burst start
  std::vector<int> burst_powers;        // antenna A's short-term power at each burst start
  std::vector<Symbol> symbols;
  std::vector<Decision> decisions;
  std::vector<FrameToken> frame_tokens;
  std::vector<RecordToken> record_tokens;
  std::vector<uint64_t> symbol_cycles;  // boundary cycle of the sample that produced each symbol
  std::vector<CancelCompute> cancel;
  std::vector<CancelInput> cancel_input;
};

class Backend {
 public:
  explicit Backend(const BackendConfig& config = BackendConfig{});
  // The ring samples the station clock when the sample leaves the matched filter, sample.cycle + MF_LATENCY
  void push(const CfSample& sample);
  // The same with the station time of that cycle given, for a station clock that is not a cycle count
  void push(const CfSample& sample, uint64_t station_time);
  void set_enable(uint16_t enable);
  // ANT_ENABLE fields, effective together with the channel enables
  void set_antenna_enable(const std::array<uint16_t, NUM_ANTENNAS>& enable);
  void set_dma_enable(bool enable);
  // ERASURE_CTRL, taken by each channel at its next FRAME_OPEN
  void set_erasure(const ErasureConfig& erasure) { payload.erasure = erasure; }
  // CANCEL_CTRL, CANCEL_STEP and the phase increments the canceller reads
  void set_cancel(const CancelConfig& cancel) { canceller.config = cancel; }
  // A write to the phase increment of `channel`
  void retune(int channel) { canceller.retune(channel); }
  // Enters the chain at the payload unit
  void push_frame_token(const FrameToken& token);
  std::vector<Record> records;
  Counters counters;
  Trace trace;
  Canceller canceller;
  MatchedFilter matched_filter;
  BurstDetect burst_detect;
  Timing timing;
  Detector detector;
  FrameSync frame_sync;
  Payload payload;
  Dma dma;

 private:
  void symbols_out(std::vector<Symbol>& symbols);
  void frame_tokens_out(std::vector<FrameToken>& tokens, const FrameSyncEvents& events, int channel);
  void update_antenna_enable();
  uint16_t enable_ = 0;
  std::array<uint16_t, NUM_ANTENNAS> antenna_enable_{0xFFFF, 0};
  uint64_t station_time_base_ = 0;
  uint64_t cycle_ = 0;
  std::array<uint64_t, NUM_CHANNELS> samples_{};
  std::vector<Symbol> symbols_;
  std::vector<FrameToken> frame_tokens_;
  std::vector<RecordToken> record_tokens_;
};

// Record header fields, as the host reads them
struct RecordHeader {
  uint64_t time_stamp = 0;
  int length = 0, frame_type = 0, frame_sequence = 0, channel = 0, status = 0;
  std::array<int, NUM_ANTENNAS> power{};
  Weights weights;
  int timing = 0, frequency = 0;
  int corrected_bytes = 0, failed_codewords = 0, payload_bytes = 0;
  uint32_t sequence = 0;
};
RecordHeader parse_record_header(const std::vector<uint8_t>& bytes);

}  // namespace lrx
