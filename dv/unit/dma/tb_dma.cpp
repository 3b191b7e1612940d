// DMA unit testbench: payload-unit token source, AXI4 memory slave, host ring
// model and a reference of the records written from the DMA design section.
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_lrx_dma.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 16;
constexpr uint32_t kMemBase = 0x10000000u;
constexpr uint32_t kRingStride = 1u << 20;
constexpr uint32_t kMemSize = kChannels * kRingStride;
constexpr int kSlotBytes = 2048;
constexpr int kCodewordBytes = 249;
constexpr int kHeaderBytes = 32;
constexpr int kMaxPayload = 2000;
constexpr int kDefaultLatency = 180;
constexpr int kMaxStall = 1440;
constexpr uint64_t kWatchdog = 4000000;

enum Kind { kOpen = 0, kData = 1, kClose = 2 };

int g_errors = 0;
uint64_t g_cycle = 0;

void error(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::printf("ERROR cycle %llu: ", static_cast<unsigned long long>(g_cycle));
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  if (++g_errors > 30) {
    std::printf("FAIL: too many errors\n");
    std::exit(1);
  }
}

struct Rng {
  std::mt19937_64 engine;
  explicit Rng(uint64_t seed) : engine(seed) {}
  uint64_t below(uint64_t n) { return n ? engine() % n : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(engine) < p; }
};

// Beat and record of the reference
struct Beat {
  uint16_t offset;
  uint16_t strobe;
  uint8_t data[16];
  bool first, last, final;
  int codeword;
};

struct Record {
  int channel = 0;
  uint64_t time_stamp = 0;
  uint16_t length = 0;
  uint8_t frame_type = 0, frame_sequence = 0;
  uint16_t timing = 0, frequency = 0, power = 0, power_b = 0;
  // weights_t: mask 2, shifted 1, shift 3
  uint8_t mask = 1, shifted = 0, shift = 0;
  uint8_t close_status = 0;
  uint16_t corrected = 0, failed = 0;
  bool errata_corrected = false, conflict = false;
  bool reference = false;
  std::vector<uint8_t> payload;
  std::vector<Beat> beats;
  int codewords = 0;
  int codewords_sent = 0;

  // Outcome
  enum { kPending, kAllocated, kDropped } outcome = kPending;
  uint16_t ring_index = 0;
  uint32_t sequence = 0;
  uint64_t alloc_cycle = 0;
  uint64_t close_fire_cycle = UINT64_MAX;
  uint64_t last_token_cycle = 0;
  uint64_t header_response_cycle = 0;
  bool header_error = false;
  std::set<int> error_codewords;
  std::vector<uint64_t> data_fire_cycles;
  bool checked = false;
  int data_bursts_issued = 0;
  int data_bursts_answered = 0;
  int last_codeword_issued = -1;
  bool header_issued = false;
};

uint16_t popcount16(uint16_t v) { return static_cast<uint16_t>(__builtin_popcount(v)); }

std::unique_ptr<Record> make_record(Rng& rng, int channel, int payload_bytes, bool complete) {
  auto rec = std::make_unique<Record>();
  rec->channel = channel;
  rec->time_stamp = rng.engine();
  rec->length = static_cast<uint16_t>(rng.below(4096));
  rec->frame_type = static_cast<uint8_t>(rng.below(16));
  rec->frame_sequence = static_cast<uint8_t>(rng.below(256));
  rec->timing = static_cast<uint16_t>(rng.below(65536));
  rec->frequency = static_cast<uint16_t>(rng.below(65536));
  rec->power = static_cast<uint16_t>(rng.below(65536));
  rec->power_b = static_cast<uint16_t>(rng.below(65536));
  rec->mask = static_cast<uint8_t>(1 + rng.below(3));
  if (rec->mask == 3) {
    rec->shifted = static_cast<uint8_t>(rng.below(2));
    rec->shift = static_cast<uint8_t>(rng.below(8));
  }
  rec->close_status = static_cast<uint8_t>((complete || rng.chance(0.8)) ? 0 : 1 + rng.below(2));
  rec->corrected = static_cast<uint16_t>(rng.below(65536));
  rec->failed = static_cast<uint16_t>(rng.chance(0.7) ? 0 : rng.below(65536));
  rec->errata_corrected = rng.chance(0.3);
  rec->conflict = rec->failed != 0 && rng.chance(0.3);
  rec->reference = rng.chance(0.5);
  rec->payload.resize(payload_bytes);
  for (auto& byte : rec->payload) byte = static_cast<uint8_t>(rng.engine());
  rec->codewords = (payload_bytes + kCodewordBytes - 1) / kCodewordBytes;
  for (int cw = 0; cw < rec->codewords; cw++) {
    int start = kHeaderBytes + kCodewordBytes * cw;
    int count = std::min(kCodewordBytes, payload_bytes - kCodewordBytes * cw);
    int end = start + count;
    int first_beat = start & ~15;
    for (int offset = first_beat; offset < end; offset += 16) {
      Beat beat{};
      beat.offset = static_cast<uint16_t>(offset);
      for (int lane = 0; lane < 16; lane++) {
        int byte = offset + lane;
        if (byte >= start && byte < end) {
          beat.strobe |= static_cast<uint16_t>(1u << lane);
          beat.data[lane] = rec->payload[byte - kHeaderBytes];
        } else {
          beat.data[lane] = static_cast<uint8_t>(rng.engine());
        }
      }
      beat.first = offset == first_beat;
      beat.last = offset + 16 >= end;
      beat.final = cw == rec->codewords - 1;
      beat.codeword = cw;
      rec->beats.push_back(beat);
    }
  }
  // An aborted or overrun frame ends after the codewords drained so far,
  // none of them marked final
  if (rec->close_status != 0 && rec->codewords > 1 && rng.chance(0.5)) {
    int kept = static_cast<int>(rng.below(rec->codewords));
    std::vector<Beat> beats;
    for (auto beat : rec->beats)
      if (beat.codeword < kept) {
        beat.final = false;
        beats.push_back(beat);
      }
    rec->beats = beats;
  }
  for (auto& beat : rec->beats)
    if (beat.first) rec->codewords_sent++;
  return rec;
}

// Token source in the payload unit's format
struct Token {
  Kind kind;
  int channel;
  Record* rec;
  int beat;  // for data
};

struct Generator {
  struct Channel {
    std::deque<Record*> records;
    int stage = 0;  // 0 open, 1 data, 2 close
    int beat = 0;
    uint64_t next_cycle = 0;
  };
  Channel channels[kChannels];
  bool have_token = false;
  Token token{};
  int burst_channel = -1;
  double gap = 0.2;
  int record_spacing = 0;
  bool first_cycle_token = false;

  void reset() {
    for (auto& ch : channels) ch = Channel();
    have_token = false;
    burst_channel = -1;
  }

  bool busy() const {
    if (have_token) return true;
    for (auto& ch : channels)
      if (!ch.records.empty()) return true;
    return false;
  }

  void add(Record* rec) { channels[rec->channel].records.push_back(rec); }

  void choose(Rng& rng) {
    if (have_token) return;
    int pick = -1;
    if (burst_channel >= 0) {
      pick = burst_channel;
    } else {
      if (!first_cycle_token && rng.chance(gap)) return;
      int candidates[kChannels];
      int n = 0;
      for (int c = 0; c < kChannels; c++)
        if (!channels[c].records.empty() && channels[c].next_cycle <= g_cycle) candidates[n++] = c;
      if (n == 0) return;
      pick = candidates[rng.below(n)];
    }
    Channel& ch = channels[pick];
    Record* rec = ch.records.front();
    token.channel = pick;
    token.rec = rec;
    if (ch.stage == 0) {
      token.kind = kOpen;
    } else if (ch.stage == 1) {
      token.kind = kData;
      token.beat = ch.beat;
    } else {
      token.kind = kClose;
    }
    have_token = true;
  }

  // Token accepted
  void fired() {
    Channel& ch = channels[token.channel];
    Record* rec = token.rec;
    have_token = false;
    if (token.kind == kOpen) {
      ch.stage = rec->beats.empty() ? 2 : 1;
      ch.beat = 0;
    } else if (token.kind == kData) {
      const Beat& beat = rec->beats[token.beat];
      rec->data_fire_cycles.push_back(g_cycle);
      if (beat.last && beat.final) rec->last_token_cycle = g_cycle;
      burst_channel = beat.last ? -1 : token.channel;
      ch.beat++;
      if (ch.beat == static_cast<int>(rec->beats.size())) ch.stage = 2;
    } else {
      rec->close_fire_cycle = g_cycle;
      ch.records.pop_front();
      ch.stage = 0;
      ch.next_cycle = g_cycle + record_spacing;
    }
  }

  void drive(Vtb_lrx_dma* top) {
    top->i_valid = have_token;
    if (!have_token) return;
    Record* rec = token.rec;
    top->i_kind = token.kind;
    top->i_channel = token.channel;
    top->i_time_stamp = rec->time_stamp;
    top->i_length = rec->length & 0xFFF;
    top->i_frame_type = rec->frame_type;
    top->i_frame_sequence = rec->frame_sequence;
    top->i_timing = rec->timing;
    top->i_frequency = rec->frequency;
    top->i_power = rec->power;
    top->i_power_b = rec->power_b;
    top->i_weights = rec->mask << 4 | rec->shifted << 3 | rec->shift;
    top->i_reference = rec->reference;
    top->i_status = rec->close_status;
    top->i_corrected_bytes = rec->corrected;
    top->i_failed_codewords = rec->failed;
    top->i_errata_corrected = rec->errata_corrected;
    top->i_conflict = rec->conflict;
    if (token.kind == kData) {
      const Beat& beat = rec->beats[token.beat];
      top->i_offset = beat.offset;
      top->i_burst_first = beat.first;
      top->i_burst_last = beat.last;
      top->i_final_codeword = beat.final;
      top->i_strobe = beat.strobe;
      for (int word = 0; word < 4; word++) {
        uint32_t value = 0;
        for (int b = 0; b < 4; b++) value |= static_cast<uint32_t>(beat.data[word * 4 + b]) << (8 * b);
        top->i_data[word] = value;
      }
    } else {
      top->i_offset = 0;
      top->i_burst_first = 0;
      top->i_burst_last = 0;
      top->i_final_codeword = 0;
      top->i_strobe = 0;
      for (int word = 0; word < 4; word++) top->i_data[word] = 0xDEADBEEF;
    }
  }
};

// Testbench state shared by the models
struct Bench {
  Vtb_lrx_dma* top;
  Rng rng;
  std::vector<uint8_t> memory;
  std::vector<std::unique_ptr<Record>> records;
  Generator gen;

  // Configuration driven
  bool enable = true;
  uint32_t ring_base[kChannels];
  int ring_log2[kChannels];
  uint16_t free_index[kChannels];
  uint8_t irq_count = 1;
  uint32_t irq_timeout = 0;
  bool header_error_clear = false;
  uint16_t ring_reset = 0;
  std::deque<std::pair<uint64_t, bool>> enable_history;
  std::deque<std::vector<uint16_t>> free_history;
  std::vector<uint64_t> disable_cycles;

  // Allocation tracking
  uint16_t alloc[kChannels];
  uint16_t done[kChannels];
  uint32_t next_sequence[kChannels];
  std::deque<Record*> opens[kChannels];
  std::map<uint16_t, Record*> slots[kChannels];
  uint64_t drops = 0, allocations = 0;
  uint64_t drops_per_channel[kChannels];

  // Host
  uint16_t consumed[kChannels];
  bool host_active = true;
  double host_rate = 1.0;
  uint64_t records_checked = 0, header_errors_seen = 0, aborted_checked = 0, partial_bursts = 0;
  uint64_t errata_status_seen = 0, conflict_status_seen = 0, reference_status_seen = 0;
  std::deque<std::pair<uint64_t, std::pair<int, uint16_t>>> pending_frees;
  int host_free_delay = 0;

  // AXI slave
  struct Burst {
    uint32_t addr;
    int beats;
    int received = 0;
    bool header = false;
    int channel = 0;
    Record* rec = nullptr;
    int codeword = -1;
    std::vector<std::pair<uint16_t, std::vector<uint8_t>>> data;
    bool error = false;
    uint64_t due = 0;
  };
  std::deque<Burst> address_queue;  // AW accepted, data incomplete
  std::deque<Burst> response_queue;
  int outstanding = 0;
  int latency = kDefaultLatency;
  double aw_ready_p = 1.0, w_ready_p = 1.0;
  double long_stall_p = 0.0;
  uint64_t aw_stall_until = 0, w_stall_until = 0;
  uint64_t last_due = 0;
  uint64_t longest_stall = 0;
  std::function<bool(const Burst&)> inject;
  uint64_t data_errors = 0, header_error_count = 0;

  // Previous-cycle values for stability checks
  bool prev_aw_stall = false, prev_w_stall = false;
  uint32_t prev_awaddr = 0;
  uint8_t prev_awlen = 0;
  uint32_t prev_wdata[4];
  uint16_t prev_wstrb = 0;
  bool prev_wlast = false;

  // Reference of events and status
  uint32_t irq_pending = 0, irq_age = 0;
  bool irq_expected = false;
  bool header_error_valid = false;
  int header_error_channel = 0;
  uint16_t header_error_index = 0;
  uint32_t header_error_sequence = 0;
  uint64_t irq_pulses = 0;

  explicit Bench(Vtb_lrx_dma* t, uint64_t seed) : top(t), rng(seed), memory(kMemSize, 0) {
    for (int c = 0; c < kChannels; c++) {
      ring_base[c] = kMemBase + c * kRingStride;
      ring_log2[c] = 3;
      free_index[c] = 0;
    }
    clear_models();
  }

  void clear_models() {
    for (int c = 0; c < kChannels; c++) {
      alloc[c] = done[c] = consumed[c] = free_index[c] = 0;
      next_sequence[c] = 1;
      opens[c].clear();
      slots[c].clear();
      drops_per_channel[c] = 0;
    }
    gen.reset();
    address_queue.clear();
    response_queue.clear();
    pending_frees.clear();
    outstanding = 0;
    last_due = 0;
    irq_pending = irq_age = 0;
    irq_expected = false;
    header_error_valid = false;
    prev_aw_stall = prev_w_stall = false;
    aw_stall_until = w_stall_until = 0;
    free_history.clear();
    enable_history.clear();
  }

  Record* new_record(int channel, int payload_bytes, bool complete = false) {
    records.push_back(make_record(rng, channel, payload_bytes, complete));
    return records.back().get();
  }

  uint32_t slot_address(int channel, uint16_t index) const {
    int log2 = std::min(ring_log2[channel], 8);
    return (ring_base[channel] & ~0x7FFu) + (index & ((1u << log2) - 1)) * kSlotBytes;
  }

  uint8_t* mem(uint32_t addr) {
    if (addr < kMemBase || addr >= kMemBase + kMemSize) {
      error("address %08x outside memory", addr);
      return &memory[0];
    }
    return &memory[addr - kMemBase];
  }

  // Host: fill rings with zero sequence words, as software does after reset
  void clear_rings() {
    for (int c = 0; c < kChannels; c++)
      for (int s = 0; s < 256; s++) std::memset(mem(ring_base[c] + s * kSlotBytes + 28), 0, 4);
  }

  void drive() {
    top->i_dma_enable = enable;
    for (int c = 0; c < kChannels; c++) {
      top->i_ring_base[c] = ring_base[c];
      top->i_ring_log2_slots[c] = ring_log2[c];
      top->i_free_index[c] = free_index[c];
    }
    top->i_irq_count = irq_count;
    top->i_irq_timeout = irq_timeout;
    top->i_header_error_clear = header_error_clear;
    top->i_ring_reset = ring_reset;
    gen.choose(rng);
    gen.drive(top);

    // Slave readiness
    if (long_stall_p > 0 && rng.chance(long_stall_p)) {
      aw_stall_until = g_cycle + rng.below(kMaxStall + 1);
      longest_stall = std::max(longest_stall, aw_stall_until - g_cycle);
    }
    if (long_stall_p > 0 && rng.chance(long_stall_p)) {
      w_stall_until = g_cycle + rng.below(kMaxStall + 1);
      longest_stall = std::max(longest_stall, w_stall_until - g_cycle);
    }
    top->i_awready = g_cycle >= aw_stall_until && rng.chance(aw_ready_p);
    top->i_wready = g_cycle >= w_stall_until && rng.chance(w_ready_p);
    top->i_bid = 0;
    if (!response_queue.empty() && response_queue.front().due <= g_cycle) {
      top->i_bvalid = 1;
      top->i_bresp = response_queue.front().error ? 2 : 0;
    } else {
      top->i_bvalid = 0;
      top->i_bresp = 0;
    }
  }

  // Find the ring index owned by the DMA that maps to this slot
  bool owner(uint32_t addr, int& channel, uint16_t& index) {
    if (addr < kMemBase || addr >= kMemBase + kMemSize) return false;
    channel = static_cast<int>((addr - kMemBase) / kRingStride);
    uint16_t owned = static_cast<uint16_t>(alloc[channel] - done[channel]);
    for (uint16_t k = 0; k < owned; k++) {
      uint16_t candidate = static_cast<uint16_t>(done[channel] + k);
      if (slot_address(channel, candidate) == (addr & ~0x7FFu)) {
        index = candidate;
        return true;
      }
    }
    return false;
  }

  void on_address(uint32_t addr, int len) {
    Burst burst;
    burst.addr = addr;
    burst.beats = len + 1;
    if (top->o_awsize != 4 || top->o_awburst != 1 || top->o_awid != 0 || top->o_awlock != 0)
      error("AW attributes size %d burst %d id %d", top->o_awsize, top->o_awburst, top->o_awid);
    if (len > 16) error("AWLEN %d above 16", len);
    if (addr & 15) error("unaligned address %08x", addr);
    if ((addr & 0x7FF) + 16 * (len + 1) > kSlotBytes) error("burst at %08x len %d crosses the slot", addr, len);
    if (++outstanding > 4) error("%d bursts outstanding", outstanding);
    uint16_t index = 0;
    if (!owner(addr, burst.channel, index)) {
      error("write to %08x outside the slots owned by the DMA", addr);
    } else {
      auto it = slots[burst.channel].find(index);
      if (it == slots[burst.channel].end()) {
        error("no record for channel %d index %d", burst.channel, index);
      } else {
        burst.rec = it->second;
        Record* rec = burst.rec;
        // Every older record of the channel has all its data issued
        uint16_t age = static_cast<uint16_t>(index - done[burst.channel]);
        for (auto& entry : slots[burst.channel]) {
          Record* older = entry.second;
          if (static_cast<uint16_t>(entry.first - done[burst.channel]) >= age || was_aborted(older)) continue;
          if (older->data_bursts_issued != older->codewords_sent)
            error("ch %d index %d written before %d bursts of index %d", burst.channel, index,
                  older->codewords_sent - older->data_bursts_issued, entry.first);
        }
        uint32_t offset = addr & 0x7FF;
        if (offset == 0) {
          burst.header = true;
          if (len != 1) error("header burst of %d beats", len + 1);
          if (rec->header_issued) error("second header for channel %d index %d", burst.channel, index);
          if (rec->data_bursts_answered != rec->data_bursts_issued)
            error("header of channel %d index %d before its data responses", burst.channel, index);
          rec->header_issued = true;
        } else {
          int cw = -1;
          for (int k = 0; k < rec->codewords; k++)
            if (static_cast<uint32_t>((kHeaderBytes + kCodewordBytes * k) & ~15) == offset) cw = k;
          if (cw < 0) {
            error("data burst at slot offset %d matches no codeword", offset);
          } else {
            int expected = 0;
            for (auto& beat : rec->beats)
              if (beat.codeword == cw) expected++;
            if (len + 1 > expected || (len + 1 < expected && !was_aborted(rec)))
              error("codeword %d burst of %d beats, expected %d", cw, len + 1, expected);
            if (len + 1 < expected) partial_bursts++;
            // Mid-frame bursts leave the fourth outstanding burst free
            bool final = false;
            for (auto& beat : rec->beats)
              if (beat.codeword == cw) final = beat.final;
            if (!final && len + 1 == expected && outstanding > 3)
              error("mid-frame burst issued with %d others outstanding", outstanding - 1);
            if (cw <= rec->last_codeword_issued) error("codeword %d issued after %d", cw, rec->last_codeword_issued);
            if (rec->header_issued) error("data after the header");
            rec->last_codeword_issued = cw;
          }
          burst.codeword = cw;
          rec->data_bursts_issued++;
        }
      }
    }
    address_queue.push_back(burst);
  }

  void on_data(const uint32_t* wdata, uint16_t strobe, bool last) {
    if (address_queue.empty()) {
      error("W beat without an address");
      return;
    }
    Burst& burst = address_queue.front();
    std::vector<uint8_t> bytes(16);
    for (int b = 0; b < 16; b++) bytes[b] = static_cast<uint8_t>(wdata[b / 4] >> (8 * (b % 4)));
    burst.data.push_back({strobe, bytes});
    burst.received++;
    if (last != (burst.received == burst.beats))
      error("WLAST %d on beat %d of %d", last, burst.received, burst.beats);
    if (burst.received < burst.beats && !last) return;
    burst.error = inject && burst.rec && inject(burst);
    if (!burst.error) {
      for (int beat = 0; beat < static_cast<int>(burst.data.size()); beat++)
        for (int b = 0; b < 16; b++)
          if (burst.data[beat].first & (1u << b)) *mem(burst.addr + 16 * beat + b) = burst.data[beat].second[b];
    } else if (burst.rec) {
      if (burst.header) {
        burst.rec->header_error = true;
        header_error_count++;
      } else {
        burst.rec->error_codewords.insert(burst.codeword);
        data_errors++;
      }
    }
    uint64_t extra = (long_stall_p > 0 && rng.chance(long_stall_p * 20)) ? rng.below(kMaxStall + 1) : 0;
    longest_stall = std::max(longest_stall, extra);
    burst.due = std::max(g_cycle + latency + extra, last_due + 1);
    last_due = burst.due;
    response_queue.push_back(burst);
    address_queue.pop_front();
  }

  bool was_aborted(const Record* rec) const {
    for (uint64_t t0 : disable_cycles)
      if (rec->alloc_cycle <= t0 && (rec->close_fire_cycle == UINT64_MAX || rec->close_fire_cycle >= t0)) return true;
    return false;
  }

  // Host check of one completed slot
  void check_record(Record* rec) {
    int c = rec->channel;
    uint32_t base = slot_address(c, rec->ring_index);
    uint8_t* slot = mem(base);
    uint32_t seq_word;
    std::memcpy(&seq_word, slot + 28, 4);
    rec->checked = true;
    if (rec->header_error) {
      header_errors_seen++;
      if (seq_word == rec->sequence) error("failed header of ch %d seq %u reads as complete", c, rec->sequence);
      std::memset(slot + 28, 0, 4);
      return;
    }
    if (seq_word != rec->sequence) {
      error("ch %d index %d sequence %u, expected %u", c, rec->ring_index, seq_word, rec->sequence);
      return;
    }
    bool aborted = was_aborted(rec);
    auto get16 = [&](int off) { return static_cast<uint16_t>(slot[off] | (slot[off + 1] << 8)); };
    uint64_t time_stamp = 0;
    for (int b = 0; b < 8; b++) time_stamp |= static_cast<uint64_t>(slot[b]) << (8 * b);
    uint8_t status = static_cast<uint8_t>((aborted ? 1 : rec->close_status) | (rec->error_codewords.empty() ? 0 : 4) |
                                          ((!aborted && rec->failed) ? 8 : 0) |
                                          ((!aborted && rec->errata_corrected) ? 16 : 0) |
                                          ((!aborted && rec->conflict) ? 32 : 0) | (rec->reference ? 64 : 0));
    int beats_written = static_cast<int>(rec->beats.size());
    int payload_bytes = 0;
    for (auto& beat : rec->beats) payload_bytes += popcount16(beat.strobe);
    if (aborted) {
      // A prefix of the beats accepted before the abort
      int bytes = get16(24);
      int sum = 0, k = 0;
      while (k < static_cast<int>(rec->beats.size()) && sum < bytes) sum += popcount16(rec->beats[k++].strobe);
      int fired_before = 0;
      for (uint64_t t : rec->data_fire_cycles)
        for (uint64_t t0 : disable_cycles)
          if (t < t0 && rec->alloc_cycle <= t0) {
            fired_before++;
            break;
          }
      if (sum != bytes || k > fired_before)
        error("aborted ch %d payload bytes %d not a prefix of %d accepted beats", c, bytes, fired_before);
      beats_written = k;
      payload_bytes = bytes;
      aborted_checked++;
    }
    struct Field {
      const char* name;
      uint64_t got, want;
    } fields[] = {
        {"time stamp", time_stamp, rec->time_stamp},
        {"length", get16(8), static_cast<uint64_t>(rec->length & 0xFFF)},
        {"frame type and weight", slot[10],
         static_cast<uint64_t>(rec->frame_type | rec->shift << 4 | rec->shifted << 7)},
        {"frame sequence", slot[11], rec->frame_sequence},
        {"channel and antennas", slot[12], static_cast<uint64_t>(c | rec->mask << 4)},
        {"status", slot[13], status},
        {"power A", get16(14), rec->power},
        {"timing", get16(16), rec->timing},
        {"frequency", get16(18), rec->frequency},
        {"corrected", get16(20), aborted ? 0u : rec->corrected},
        {"failed", get16(22), aborted ? 0u : rec->failed},
        {"payload bytes", get16(24), static_cast<uint64_t>(payload_bytes)},
        {"power B", get16(26), rec->power_b},
    };
    for (auto& field : fields)
      if (field.got != field.want)
        error("ch %d seq %u %s %llx, expected %llx", c, rec->sequence, field.name,
              static_cast<unsigned long long>(field.got), static_cast<unsigned long long>(field.want));
    for (int k = 0; k < beats_written; k++) {
      const Beat& beat = rec->beats[k];
      if (rec->error_codewords.count(beat.codeword)) continue;
      for (int lane = 0; lane < 16; lane++) {
        if (!(beat.strobe & (1u << lane))) continue;
        uint8_t got = slot[beat.offset + lane];
        // A later codeword may share this beat, its bytes are checked with it
        if (got != beat.data[lane]) {
          error("ch %d seq %u byte %d is %02x, expected %02x", c, rec->sequence, beat.offset + lane, got,
                beat.data[lane]);
          break;
        }
      }
    }
    std::memset(slot + 28, 0, 4);
    records_checked++;
    if (slot[13] & 16) errata_status_seen++;
    if (slot[13] & 32) conflict_status_seen++;
    if (slot[13] & 64) reference_status_seen++;
  }

  void host() {
    // Delayed free index writes
    while (!pending_frees.empty() && pending_frees.front().first <= g_cycle) {
      auto& entry = pending_frees.front().second;
      free_index[entry.first] = entry.second;
      pending_frees.pop_front();
    }
    if (!host_active) return;
    for (int c = 0; c < kChannels; c++) {
      if (!rng.chance(host_rate)) continue;
      bool freed = false;
      while (consumed[c] != done[c]) {
        auto it = slots[c].find(consumed[c]);
        if (it == slots[c].end()) {
          error("done slot %d of channel %d has no record", consumed[c], c);
        } else {
          check_record(it->second);
          slots[c].erase(it);
        }
        consumed[c]++;
        freed = true;
      }
      if (freed) pending_frees.push_back({g_cycle + host_free_delay, {c, consumed[c]}});
    }
  }

  // Free index values seen by the DMA in recent cycles
  bool ring_full_recently(int c) const {
    int slots_in_ring = 1 << std::min(ring_log2[c], 8);
    for (auto& values : free_history)
      if (static_cast<uint16_t>(alloc[c] - values[c]) >= slots_in_ring) return true;
    return false;
  }

  bool disabled_recently() const {
    for (auto& entry : enable_history)
      if (!entry.second) return true;
    return false;
  }

  // One clock cycle
  void cycle() {
    drive();
    top->i_clk = 0;
    top->eval();

    bool token_fire = top->i_valid && top->o_ready && top->i_rst_n;
    bool aw_fire = top->o_awvalid && top->i_awready;
    bool w_fire = top->o_wvalid && top->i_wready;
    bool b_fire = top->i_bvalid && top->o_bready;
    uint32_t awaddr = top->o_awaddr;
    int awlen = top->o_awlen;
    uint32_t wdata[4];
    for (int w = 0; w < 4; w++) wdata[w] = top->o_wdata[w];
    uint16_t wstrb = top->o_wstrb;
    bool wlast = top->o_wlast;

    // Stability while stalled
    if (prev_aw_stall && (!top->o_awvalid || awaddr != prev_awaddr || awlen != prev_awlen))
      error("AW changed while stalled");
    if (prev_w_stall &&
        (!top->o_wvalid || wstrb != prev_wstrb || wlast != prev_wlast || std::memcmp(wdata, prev_wdata, 16)))
      error("W changed while stalled");
    prev_aw_stall = top->o_awvalid && !top->i_awready;
    prev_w_stall = top->o_wvalid && !top->i_wready;
    prev_awaddr = awaddr;
    prev_awlen = static_cast<uint8_t>(awlen);
    std::memcpy(prev_wdata, wdata, 16);
    prev_wstrb = wstrb;
    prev_wlast = wlast;
    if (!top->o_bready) error("BREADY low out of reset");

    // Response reference
    bool header_response = false, error_response = false;
    int response_channel = 0;
    Burst answered;
    if (b_fire) {
      if (response_queue.empty()) {
        error("response handshake with nothing due");
      } else {
        answered = response_queue.front();
        response_queue.pop_front();
        outstanding--;
        header_response = answered.header;
        error_response = answered.error;
        response_channel = answered.channel;
      }
    }

    // Interrupt coalescing reference
    uint32_t sum = irq_pending + (header_response ? 1 : 0);
    bool fire = sum != 0 && ((irq_count != 0 && sum >= irq_count) ||
                             (irq_timeout != 0 && irq_pending != 0 && irq_age >= irq_timeout));
    if (fire) {
      irq_pending = 0;
      irq_age = 0;
    } else {
      irq_pending = sum;
      irq_age = sum ? std::min<uint32_t>(irq_age + 1, 0xFFFFFF) : 0;
    }

    // Header error reference
    bool clear = header_error_clear;
    if (header_response && error_response && (!header_error_valid || clear)) {
      header_error_valid = true;
      header_error_channel = response_channel;
      header_error_index = answered.rec ? answered.rec->ring_index : 0;
      header_error_sequence = answered.rec ? answered.rec->sequence : 0;
    } else if (clear) {
      header_error_valid = false;
    }

    top->i_clk = 1;
    top->eval();

    // Models after the edge
    if (token_fire) {
      if (gen.token.kind == kOpen) opens[gen.token.channel].push_back(gen.token.rec);
      gen.fired();
      gen.first_cycle_token = false;
    }
    if (aw_fire) on_address(awaddr, awlen);
    if (w_fire) on_data(wdata, wstrb, wlast);
    if (b_fire && answered.rec) {
      if (answered.header) {
        answered.rec->header_response_cycle = g_cycle;
        done[answered.channel]++;
      } else {
        answered.rec->data_bursts_answered++;
      }
    }

    // Registered outputs
    if (top->o_irq_records != fire) error("irq_records %d, expected %d", top->o_irq_records, fire);
    if (fire) irq_pulses++;
    if (top->o_record_done_valid != header_response ||
        (header_response && top->o_record_done_channel != response_channel))
      error("record_done event %d ch %d, expected %d ch %d", top->o_record_done_valid, top->o_record_done_channel,
            header_response, response_channel);
    bool bus_error = b_fire && error_response;
    if (top->o_bus_error_valid != bus_error || (bus_error && top->o_bus_error_channel != response_channel))
      error("bus_error event %d, expected %d", top->o_bus_error_valid, bus_error);
    if (top->o_header_error != header_error_valid ||
        (header_error_valid &&
         (top->o_header_error_channel != header_error_channel || top->o_header_error_index != header_error_index ||
          top->o_header_error_sequence != header_error_sequence)))
      error("header error %d ch %d idx %d seq %u, expected %d ch %d idx %d seq %u", top->o_header_error,
            top->o_header_error_channel, top->o_header_error_index, top->o_header_error_sequence,
            header_error_valid, header_error_channel, header_error_index, header_error_sequence);

    // Allocation and drop decisions, in OPEN order per channel
    for (int c = 0; c < kChannels; c++) {
      if (ring_reset & (1u << c)) {
        alloc[c] = 0;
        done[c] = 0;
      }
      uint16_t observed = top->o_alloc_index[c];
      if (observed != alloc[c]) {
        if (observed != static_cast<uint16_t>(alloc[c] + 1) || opens[c].empty()) {
          error("alloc index of ch %d moved from %d to %d", c, alloc[c], observed);
          alloc[c] = observed;
          continue;
        }
        Record* rec = opens[c].front();
        opens[c].pop_front();
        rec->outcome = Record::kAllocated;
        rec->ring_index = alloc[c];
        rec->alloc_cycle = g_cycle;
        rec->sequence = next_sequence[c];
        next_sequence[c] = next_sequence[c] == 0xFFFFFFFFu ? 1 : next_sequence[c] + 1;
        slots[c][alloc[c]] = rec;
        alloc[c] = observed;
        allocations++;
        if (!enable) {
          bool recent = false;
          for (auto& entry : enable_history)
            if (entry.second) recent = true;
          if (!recent) error("ch %d allocated while disabled", c);
        }
      }
      int ring_slots = 1 << std::min(ring_log2[c], 8);
      if (static_cast<uint16_t>(alloc[c] - free_index[c]) > ring_slots && host_free_delay == 0 && !ring_reset)
        error("ch %d holds %d slots in a ring of %d", c, static_cast<uint16_t>(alloc[c] - free_index[c]),
              ring_slots);
      if (top->o_done_index[c] != done[c]) error("done index of ch %d is %d, expected %d", c, top->o_done_index[c], done[c]);
    }
    if (top->o_ring_full_drop_valid) {
      int c = top->o_ring_full_drop_channel;
      if (opens[c].empty()) {
        error("drop on ch %d without an OPEN", c);
      } else {
        Record* rec = opens[c].front();
        opens[c].pop_front();
        rec->outcome = Record::kDropped;
        drops++;
        drops_per_channel[c]++;
        if (!ring_full_recently(c) && !disabled_recently()) error("ch %d dropped with room in its ring", c);
      }
    }

    free_history.push_back(std::vector<uint16_t>(free_index, free_index + kChannels));
    if (free_history.size() > 4) free_history.pop_front();
    enable_history.push_back({g_cycle, enable});
    if (enable_history.size() > 4) enable_history.pop_front();

    host();

    top->i_clk = 0;
    top->eval();
    g_cycle++;
    if (g_cycle > kWatchdog) {
      std::printf("FAIL: watchdog at cycle %llu\n", static_cast<unsigned long long>(g_cycle));
      std::exit(1);
    }
  }

  void reset(int cycles) {
    top->i_rst_n = 0;
    gen.reset();
    for (int k = 0; k < cycles; k++) {
      drive();
      top->i_valid = 0;
      top->i_bvalid = 0;
      top->i_clk = 0;
      top->eval();
      top->i_clk = 1;
      top->eval();
      if (k > 0 && (top->o_awvalid || top->o_wvalid)) error("AXI valid high during reset");
      top->i_clk = 0;
      top->eval();
      g_cycle++;
    }
    clear_models();
    clear_rings();
    top->i_rst_n = 1;
  }

  void dump() {
    top->i_debug = 1;
    cycle();
    top->i_debug = 0;
    std::printf("  valid %d ready %d kind %d ch %d idle %d awvalid %d wvalid %d responses %zu outstanding %d\n",
                top->i_valid, top->o_ready, gen.token.kind, gen.token.channel, top->o_dma_idle, top->o_awvalid,
                top->o_wvalid, response_queue.size(), outstanding);
    for (int c = 0; c < kChannels; c++)
      std::printf("  ch %2d alloc %d done %d consumed %d free %d opens %zu queued %zu stage %d\n", c, alloc[c],
                  done[c], consumed[c], free_index[c], opens[c].size(), gen.channels[c].records.size(),
                  gen.channels[c].stage);
  }

  // Wait for the source, the DMA and the host to settle
  bool drain(uint64_t limit) {
    uint64_t start = g_cycle;
    int quiet = 0;
    while (g_cycle - start < limit) {
      cycle();
      bool settled = !gen.busy() && top->o_dma_idle && response_queue.empty() && pending_frees.empty();
      for (int c = 0; c < kChannels; c++)
        if (consumed[c] != done[c] || !opens[c].empty()) settled = false;
      quiet = settled ? quiet + 1 : 0;
      if (quiet > 8) return true;
    }
    error("no drain within %llu cycles", static_cast<unsigned long long>(limit));
    dump();
    return false;
  }

  // Every allocated record of this phase was checked by the host
  void audit(const char* name, uint64_t first_record) {
    uint64_t allocated = 0, checked = 0, dropped = 0;
    for (size_t k = first_record; k < records.size(); k++) {
      Record* rec = records[k].get();
      if (rec->outcome == Record::kAllocated) {
        allocated++;
        if (rec->checked) checked++;
        else error("%s: ch %d seq %u never completed", name, rec->channel, rec->sequence);
      } else if (rec->outcome == Record::kDropped) {
        dropped++;
      }
    }
    std::printf("%-22s records %4llu allocated %4llu checked %4llu dropped %4llu errors %d\n", name,
                static_cast<unsigned long long>(records.size() - first_record),
                static_cast<unsigned long long>(allocated), static_cast<unsigned long long>(checked),
                static_cast<unsigned long long>(dropped), g_errors);
  }

  void slave_defaults() {
    latency = kDefaultLatency;
    aw_ready_p = w_ready_p = 1.0;
    long_stall_p = 0.0;
    inject = nullptr;
  }
};

int random_length(Rng& rng) {
  switch (rng.below(4)) {
    case 0: return 1 + static_cast<int>(rng.below(40));
    case 1: return 240 + static_cast<int>(rng.below(20));
    case 2: return 1 + static_cast<int>(rng.below(kMaxPayload));
    default: return kMaxPayload - static_cast<int>(rng.below(10));
  }
}

// Scenarios
void basic(Bench& bench) {
  size_t first = bench.records.size();
  bench.reset(5);
  bench.gen.gap = 0.3;
  for (int k = 0; k < 60; k++) bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(4)), random_length(bench.rng)));
  bench.drain(400000);
  bench.audit("basic", first);
}

void stress(Bench& bench) {
  size_t first = bench.records.size();
  for (int c = 0; c < kChannels; c++) {
    bench.ring_log2[c] = static_cast<int>(bench.rng.below(5));
    bench.ring_base[c] = kMemBase + c * kRingStride + static_cast<uint32_t>(bench.rng.below(64)) * kSlotBytes;
  }
  bench.reset(5);
  bench.aw_ready_p = 0.7;
  bench.w_ready_p = 0.8;
  bench.long_stall_p = 0.0005;
  bench.host_rate = 0.05;
  bench.host_free_delay = 3;
  bench.gen.gap = 0.0;
  for (int k = 0; k < 400; k++)
    bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(kChannels)), random_length(bench.rng)));
  bench.drain(3000000);
  std::printf("stress: longest AXI stall %llu cycles\n", static_cast<unsigned long long>(bench.longest_stall));
  if (bench.longest_stall < 1000) error("stress: no stall near 4 us");
  bench.audit("stress 16ch stalls", first);
  bench.slave_defaults();
  bench.host_rate = 1.0;
  bench.host_free_delay = 0;
  for (int c = 0; c < kChannels; c++) {
    bench.ring_log2[c] = 3;
    bench.ring_base[c] = kMemBase + c * kRingStride;
  }
}

void ring_full(Bench& bench) {
  size_t first = bench.records.size();
  bench.ring_log2[5] = 1;
  bench.reset(5);
  bench.host_active = false;
  bench.gen.gap = 0.0;
  bench.gen.record_spacing = 600;
  for (int k = 0; k < 5; k++) bench.gen.add(bench.new_record(5, 20));
  for (int k = 0; k < 4000; k++) bench.cycle();
  if (bench.drops_per_channel[5] != 3 || bench.alloc[5] != 2)
    error("ring full: %llu drops and %d allocations, expected 3 and 2",
          static_cast<unsigned long long>(bench.drops_per_channel[5]), bench.alloc[5]);
  for (size_t k = first; k < bench.records.size(); k++)
    if (bench.records[k]->outcome == Record::kDropped && bench.records[k]->header_issued)
      error("dropped record was written");

  // Free written in the cycle the DMA decides an OPEN: the old value counts
  bench.host_active = true;
  bench.host_rate = 1.0;
  for (int k = 0; k < 1000; k++) bench.cycle();
  bench.host_active = false;
  uint16_t full_alloc = bench.alloc[5];
  bench.gen.record_spacing = 0;
  for (int k = 0; k < 2; k++) bench.gen.add(bench.new_record(5, 20));
  for (int k = 0; k < 3000; k++) bench.cycle();
  if (bench.alloc[5] != static_cast<uint16_t>(full_alloc + 2)) error("ring full: refill failed");
  Record* probe = bench.new_record(5, 20);
  bench.gen.add(probe);
  bool freed_in_decision = false;
  for (int k = 0; k < 3000; k++) {
    uint64_t before = bench.opens[5].size();
    bench.cycle();
    if (!freed_in_decision && bench.opens[5].size() > before) {
      // The OPEN fired in this cycle and is decided in the next one
      while (bench.consumed[5] != bench.done[5]) {
        auto it = bench.slots[5].find(bench.consumed[5]);
        if (it != bench.slots[5].end()) {
          bench.check_record(it->second);
          bench.slots[5].erase(it);
        }
        bench.consumed[5]++;
      }
      bench.free_index[5] = bench.consumed[5];
      freed_in_decision = true;
    }
  }
  if (!freed_in_decision || probe->outcome != Record::kDropped)
    error("ring full: free written in the decision cycle gave outcome %d, expected a drop", probe->outcome);
  Record* after = bench.new_record(5, 20);
  bench.gen.add(after);
  bench.host_active = true;
  bench.drain(100000);
  if (after->outcome != Record::kAllocated) error("ring full: OPEN after the free was not allocated");
  bench.audit("ring full", first);
  bench.ring_log2[5] = 3;
  bench.gen.record_spacing = 0;
}

void errors(Bench& bench) {
  size_t first = bench.records.size();
  bench.reset(5);
  bench.gen.gap = 0.1;
  // Errors on some data bursts and headers
  bench.inject = [&](const Bench::Burst& burst) {
    if (burst.header) return burst.rec->sequence % 7 == 3;
    return burst.codeword == 1 && burst.rec->sequence % 3 == 0;
  };
  for (int k = 0; k < 120; k++)
    bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(kChannels)), random_length(bench.rng)));
  bench.drain(1000000);
  if (bench.data_errors == 0 || bench.header_error_count == 0) error("errors: no error injected");
  bench.audit("errors data and header", first);

  // Two header errors close together on different channels
  first = bench.records.size();
  bench.header_error_clear = true;
  bench.cycle();
  bench.header_error_clear = false;
  uint64_t header_errors_before = bench.header_errors_seen;
  bench.inject = [&](const Bench::Burst& burst) { return burst.header && burst.rec->channel >= 2 && burst.rec->channel <= 3; };
  Record* a = bench.new_record(2, 30);
  Record* b = bench.new_record(3, 30);
  bench.gen.add(a);
  bench.gen.add(b);
  for (int k = 0; k < 20; k++) bench.gen.add(bench.new_record(static_cast<int>(4 + bench.rng.below(12)), random_length(bench.rng)));
  bench.drain(400000);
  Record* first_error = a->header_response_cycle <= b->header_response_cycle ? a : b;
  if (!bench.top->o_header_error || bench.top->o_header_error_channel != first_error->channel)
    error("errors: latched header error is not the first one");
  if (bench.header_errors_seen - header_errors_before != 2) error("errors: both failed slots not freed");
  bench.inject = nullptr;
  for (int k = 0; k < 16; k++) bench.gen.add(bench.new_record(k, random_length(bench.rng)));
  bench.drain(400000);
  bench.audit("errors two headers", first);
}

void long_and_short(Bench& bench) {
  size_t first = bench.records.size();
  for (int c = 1; c < kChannels; c++) bench.ring_log2[c] = 2;
  bench.reset(5);
  bench.gen.gap = 0.0;
  bench.gen.record_spacing = 150;
  bench.gen.add(bench.new_record(0, kMaxPayload));
  for (int k = 0; k < 20; k++)
    for (int c = 1; c < kChannels; c++) bench.gen.add(bench.new_record(c, 1 + static_cast<int>(bench.rng.below(40))));
  uint64_t drops_before = bench.drops;
  bench.drain(400000);
  if (bench.drops != drops_before)
    error("long and short: %llu drops", static_cast<unsigned long long>(bench.drops - drops_before));
  bench.audit("long and short", first);
  for (int c = 1; c < kChannels; c++) bench.ring_log2[c] = 3;
  bench.gen.record_spacing = 0;
}

void disable(Bench& bench) {
  size_t first = bench.records.size();
  bench.reset(5);
  bench.gen.gap = 0.0;
  for (int k = 0; k < 64; k++) bench.gen.add(bench.new_record(k % kChannels, kMaxPayload, true));
  for (int k = 0; k < 1500; k++) bench.cycle();
  // Disable in the middle of a burst, so a partly buffered burst is flushed
  while (bench.gen.burst_channel < 0 || bench.gen.channels[bench.gen.burst_channel].beat < 3) bench.cycle();
  bench.enable = false;
  bench.disable_cycles.push_back(g_cycle);
  uint64_t start = g_cycle;
  uint64_t idle_at = 0;
  while (g_cycle - start < 20000) {
    bench.cycle();
    if (g_cycle - start > 2 && bench.top->o_dma_idle) {
      idle_at = g_cycle - start;
      break;
    }
  }
  std::printf("disable to idle: %llu cycles\n", static_cast<unsigned long long>(idle_at));
  if (idle_at == 0 || idle_at > 4200) error("disable: idle after %llu cycles, bound 4200", static_cast<unsigned long long>(idle_at));
  for (int k = 0; k < 5000; k++) bench.cycle();
  std::printf("disable: %llu aborted records checked, %llu partial bursts\n",
              static_cast<unsigned long long>(bench.aborted_checked),
              static_cast<unsigned long long>(bench.partial_bursts));
  if (bench.aborted_checked == 0 || bench.partial_bursts == 0) error("disable: no record or burst was aborted");

  // New ring for channel 9 while disabled and idle
  const int moved = 9;
  if (!bench.top->o_dma_idle) error("disable: not idle before the ring change");
  bench.ring_base[moved] = kMemBase + moved * kRingStride + 37 * kSlotBytes;
  bench.ring_log2[moved] = 2;
  bench.ring_reset = 1u << moved;
  bench.free_index[moved] = 0;
  bench.consumed[moved] = 0;
  bench.slots[moved].clear();
  bench.clear_rings();
  uint64_t reset_cycle = g_cycle;
  bench.cycle();
  bench.ring_reset = 0;
  if (bench.top->o_alloc_index[moved] != 0 || bench.top->o_done_index[moved] != 0)
    error("ring reset: indices not cleared");
  for (int k = 0; k < 10; k++) bench.gen.add(bench.new_record(moved, random_length(bench.rng)));
  bench.enable = true;
  bench.drain(2000000);
  int on_new_ring = 0;
  for (size_t k = first; k < bench.records.size(); k++) {
    Record* rec = bench.records[k].get();
    if (rec->channel == moved && rec->outcome == Record::kAllocated && rec->alloc_cycle > reset_cycle) on_new_ring++;
  }
  if (on_new_ring == 0 || bench.alloc[moved] != on_new_ring)
    error("ring reset: alloc index %d after %d records on the new ring", bench.alloc[moved], on_new_ring);
  bench.audit("disable and re-enable", first);
  bench.ring_base[moved] = kMemBase + moved * kRingStride;
  bench.ring_log2[moved] = 3;
}

void mid_reset(Bench& bench) {
  bench.reset(5);
  bench.gen.gap = 0.0;
  bench.long_stall_p = 0.0002;
  for (int k = 0; k < 100; k++)
    bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(kChannels)), random_length(bench.rng)));
  for (int k = 0; k < 6000; k++) bench.cycle();
  // Abandon everything in flight
  for (auto& rec : bench.records)
    if (!rec->checked) rec->outcome = Record::kDropped;
  bench.slave_defaults();
  bench.reset(3);
  size_t first = bench.records.size();
  bench.gen.first_cycle_token = true;
  Record* early = bench.new_record(7, 300);
  bench.gen.add(early);
  bench.cycle();
  if (bench.opens[7].empty()) error("reset: token in the first cycle after reset not accepted");
  for (int k = 0; k < 60; k++)
    bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(kChannels)), random_length(bench.rng)));
  bench.drain(1000000);
  if (early->sequence != 1 || !early->checked) error("reset: first record after reset has sequence %u", early->sequence);
  bench.audit("reset mid-traffic", first);
}

void interrupts(Bench& bench) {
  size_t first = bench.records.size();
  bench.reset(5);
  bench.gen.gap = 0.5;
  bench.irq_count = 3;
  bench.irq_timeout = 0;
  uint64_t pulses = bench.irq_pulses;
  for (int k = 0; k < 30; k++) bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(kChannels)), 50));
  bench.drain(200000);
  uint64_t by_count = bench.irq_pulses - pulses;
  bench.irq_count = 0;
  bench.irq_timeout = 700;
  pulses = bench.irq_pulses;
  bench.gen.record_spacing = 3000;
  for (int k = 0; k < 10; k++) bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(2)), 50));
  bench.drain(400000);
  uint64_t by_timeout = bench.irq_pulses - pulses;
  bench.irq_count = 4;
  bench.irq_timeout = 300;
  bench.gen.record_spacing = 0;
  for (int k = 0; k < 30; k++) bench.gen.add(bench.new_record(static_cast<int>(bench.rng.below(kChannels)), 50));
  bench.drain(200000);
  std::printf("interrupt pulses: %llu by count of 3, %llu by timeout\n", static_cast<unsigned long long>(by_count),
              static_cast<unsigned long long>(by_timeout));
  if (by_count != 10 || by_timeout == 0) error("interrupts: %llu pulses for 30 records by count 3", static_cast<unsigned long long>(by_count));
  bench.irq_count = 1;
  bench.irq_timeout = 0;
  bench.audit("interrupt coalescing", first);
}

void latency(Bench& bench) {
  size_t first = bench.records.size();
  bench.reset(5);
  bench.gen.gap = 0.0;
  // One channel alone: two full codewords, the final one 17 beats
  Record* alone = bench.new_record(4, 2 * kCodewordBytes, true);
  bench.gen.add(alone);
  bench.drain(100000);
  uint64_t single = alone->header_response_cycle - alone->last_token_cycle;

  // All sixteen channels end together: hold the final bursts until every
  // channel's first codeword is written, then send them back to back
  std::vector<Record*> group;
  for (int c = 0; c < kChannels; c++) {
    Record* rec = bench.new_record(c, 2 * kCodewordBytes, true);
    group.push_back(rec);
    bench.gen.add(rec);
  }
  bench.gen.gap = 0.0;
  while (true) {
    // Hold a channel once it reaches its final codeword
    bool ready = true;
    for (int c = 0; c < kChannels; c++) {
      auto& ch = bench.gen.channels[c];
      bool held = ch.stage == 1 && ch.beat >= 16;
      ch.next_cycle = held ? UINT64_MAX : 0;
      ready = ready && held;
    }
    if (ready || g_cycle > kWatchdog - 10) break;
    bench.cycle();
  }
  for (int k = 0; k < 2000; k++) bench.cycle();
  for (int c = 0; c < kChannels; c++) bench.gen.channels[c].next_cycle = 0;
  bench.drain(100000);
  uint64_t worst = 0;
  uint64_t first_token = UINT64_MAX;
  for (Record* rec : group) first_token = std::min(first_token, rec->data_fire_cycles[16]);
  for (Record* rec : group) worst = std::max(worst, rec->header_response_cycle - rec->last_token_cycle);
  if (std::getenv("DMA_VERBOSE"))
    for (Record* rec : group)
      std::printf("  ch %d first final token %llu last token %llu header response %llu\n", rec->channel,
                  (unsigned long long)rec->data_fire_cycles[16], (unsigned long long)rec->last_token_cycle,
                  (unsigned long long)rec->header_response_cycle);
  uint64_t group_span = 0;
  for (Record* rec : group) group_span = std::max(group_span, rec->header_response_cycle - first_token);
  std::printf("latency last token to header response: one channel %llu cycles, 16 channels worst %llu (%llu from the first final token)\n",
              static_cast<unsigned long long>(single), static_cast<unsigned long long>(worst),
              static_cast<unsigned long long>(group_span));
  if (single > 2 * 180 + 40) error("latency: one channel %llu above %d", static_cast<unsigned long long>(single), 2 * 180 + 40);
  if (group_span > 2200) error("latency: 16 channels %llu above 2200", static_cast<unsigned long long>(group_span));
  bench.audit("latency", first);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_lrx_dma>(context.get());
  const char* seed = std::getenv("DMA_SEED");
  Bench bench(top.get(), seed ? std::strtoull(seed, nullptr, 0) : 0x5eed0d3a5eedULL);

  const char* only = std::getenv("DMA_ONLY");
  struct Scenario {
    const char* name;
    void (*run)(Bench&);
  } scenarios[] = {{"basic", basic},         {"ring_full", ring_full}, {"errors", errors},
                   {"long_short", long_and_short}, {"disable", disable},     {"reset", mid_reset},
                   {"interrupts", interrupts}, {"latency", latency},     {"stress", stress}};
  for (auto& scenario : scenarios)
    if (!only || std::strcmp(only, scenario.name) == 0) scenario.run(bench);

  top->final();
  if (!only) {
    std::printf("status bits: %llu records with errata, %llu with conflict, %llu with reference of %llu\n",
                static_cast<unsigned long long>(bench.errata_status_seen),
                static_cast<unsigned long long>(bench.conflict_status_seen),
                static_cast<unsigned long long>(bench.reference_status_seen),
                static_cast<unsigned long long>(bench.records_checked));
    if (bench.errata_status_seen == 0 || bench.conflict_status_seen == 0)
      error("status bits 4 and 5 were never seen set");
    if (bench.reference_status_seen == 0 || bench.reference_status_seen == bench.records_checked)
      error("status bit 6 was never seen both set and clear");
  }
  if (g_errors) {
    std::printf("FAIL: %d errors\n", g_errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
