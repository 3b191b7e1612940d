#include "axi_memory.h"

namespace {

constexpr int kSlverr = 2;

// AXI attributes the master must always drive
constexpr uint32_t kAwSize = 4;
constexpr uint32_t kAwBurstIncr = 1;
constexpr uint32_t kAwCache = 3;

uint32_t pack_attributes(const Vlrx_top &top) {
  return uint32_t(top.o_awid) | uint32_t(top.o_awsize) << 4 | uint32_t(top.o_awburst) << 8 |
         uint32_t(top.o_awlock) << 12 | uint32_t(top.o_awcache) << 16 | uint32_t(top.o_awprot) << 20 |
         uint32_t(top.o_awqos) << 24;
}

int draw_length(const StallPattern &pattern, std::mt19937_64 &rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const int limit = unit(rng) < pattern.long_fraction ? pattern.long_max : pattern.short_max;
  return std::uniform_int_distribution<int>(1, limit > 0 ? limit : 1)(rng);
}

}  // namespace

bool Staller::ready(std::mt19937_64 &rng) {
  if (remaining_ > 0) {
    remaining_--;
    return false;
  }
  if (pattern_.probability <= 0.0) return true;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  if (unit(rng) >= pattern_.probability) return true;
  remaining_ = draw_length(pattern_, rng) - 1;
  return false;
}

int Staller::draw(std::mt19937_64 &rng) {
  if (pattern_.probability <= 0.0) return 0;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  if (unit(rng) >= pattern_.probability) return 0;
  return draw_length(pattern_, rng);
}

uint8_t AxiMemory::background(uint64_t address) {
  uint64_t x = address * 0x9E3779B97F4A7C15ull + 0x5851F42D4C957F2Dull;
  x ^= x >> 31;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 29;
  return uint8_t(x);
}

AxiMemory::Page &AxiMemory::page(uint64_t address) {
  const uint64_t base = address / kPageBytes;
  auto found = pages_.find(base);
  if (found != pages_.end()) return found->second;
  Page &fresh = pages_[base];
  for (uint64_t n = 0; n < kPageBytes; n++) fresh[n] = background(base * kPageBytes + n);
  return fresh;
}

uint8_t AxiMemory::read8(uint64_t address) const {
  auto found = pages_.find(address / kPageBytes);
  if (found == pages_.end()) return background(address);
  return found->second[address % kPageBytes];
}

void AxiMemory::write8(uint64_t address, uint8_t value) { page(address)[address % kPageBytes] = value; }

uint32_t AxiMemory::read32(uint64_t address) const {
  uint32_t value = 0;
  for (int n = 3; n >= 0; n--) value = value << 8 | read8(address + n);
  return value;
}

void AxiMemory::write32(uint64_t address, uint32_t value) {
  for (int n = 0; n < 4; n++) write8(address + n, uint8_t(value >> (8 * n)));
}

uint64_t AxiMemory::read64(uint64_t address) const {
  return uint64_t(read32(address)) | uint64_t(read32(address + 4)) << 32;
}

std::vector<uint8_t> AxiMemory::read_bytes(uint64_t address, size_t count) const {
  std::vector<uint8_t> bytes(count);
  for (size_t n = 0; n < count; n++) bytes[n] = read8(address + n);
  return bytes;
}

void AxiMemory::clear_state() {
  outstanding_.clear();
  data_burst_ = 0;
  next_index_ = 0;
  bvalid_ = false;
  response_stalled_ = false;
  aw_waiting_ = false;
  w_waiting_ = false;
  address_stall_.clear();
  data_stall_.clear();
  response_stall_.clear();
}

void AxiMemory::drive(Bench &bench) {
  Vlrx_top &top = bench.top();
  std::mt19937_64 &rng = bench.rng();

  // The interconnect is reset with the block, so nothing issued before the
  // reset is answered after it
  if (bench.reset_low()) {
    clear_state();
    top.i_awready = 0;
    top.i_wready = 0;
    top.i_bvalid = 0;
    top.i_bresp = 0;
    top.i_bid = 0;
    return;
  }

  awready_ = address_stall_.ready(rng);
  wready_ = data_stall_.ready(rng);

  if (!bvalid_ && !frozen_ && !outstanding_.empty()) {
    const AxiBurst &front = outstanding_.front();
    if (front.beats == front.length && bench.cycle() >= front.respond_at) {
      if (!response_stalled_) {
        response_ready_at_ = bench.cycle() + response_stall_.draw(rng);
        response_stalled_ = true;
      }
      if (bench.cycle() >= response_ready_at_) {
        bvalid_ = true;
        response_stalled_ = false;
      }
    }
  }

  top.i_awready = awready_;
  top.i_wready = wready_;
  top.i_bvalid = bvalid_;
  top.i_bid = 0;
  if (bvalid_) {
    top.i_bresp = outstanding_.front().error ? kSlverr : 0;
  } else {
    top.i_bresp = rng() & 3;
  }
}

void AxiMemory::sample(Bench &bench) {
  Vlrx_top &top = bench.top();
  if (bench.reset_low()) {
    bench.check(!top.o_awvalid, "o_awvalid is high during reset");
    bench.check(!top.o_wvalid, "o_wvalid is high during reset");
    bench.check(!top.o_bready, "o_bready is high during reset");
    aw_waiting_ = false;
    w_waiting_ = false;
    return;
  }
  bench.check(top.o_bready, "o_bready is low while the block is out of reset");

  // Data first, so a burst whose address is taken in this cycle is not yet
  // counted as issued
  sample_data(bench);
  sample_address(bench);
  sample_response(bench);
}

void AxiMemory::sample_address(Bench &bench) {
  Vlrx_top &top = bench.top();
  const bool valid = top.o_awvalid;
  const uint32_t attributes = pack_attributes(top);

  if (aw_waiting_) {
    bench.check(valid, "o_awvalid fell before i_awready");
    if (valid) {
      bench.check(top.o_awaddr == aw_address_ && top.o_awlen == aw_length_ && attributes == aw_attributes_,
                  "AW payload changed while valid and not ready (addr 0x%08X->0x%08X len %u->%u)", aw_address_,
                  top.o_awaddr, aw_length_, top.o_awlen);
    }
  }
  aw_waiting_ = false;
  if (!valid) return;

  bench.check(top.o_awid == 0 && top.o_awsize == kAwSize && top.o_awburst == kAwBurstIncr && top.o_awlock == 0 &&
                  top.o_awcache == kAwCache && top.o_awprot == 0 && top.o_awqos == 0,
              "AW attributes id %u size %u burst %u lock %u cache %u prot %u qos %u", top.o_awid, top.o_awsize,
              top.o_awburst, top.o_awlock, top.o_awcache, top.o_awprot, top.o_awqos);
  bench.check(top.o_awlen < kMaxBeats, "o_awlen %u, at most %d beats allowed", top.o_awlen, kMaxBeats);

  if (!awready_) {
    aw_waiting_ = true;
    aw_address_ = top.o_awaddr;
    aw_length_ = top.o_awlen;
    aw_attributes_ = attributes;
    return;
  }

  AxiBurst burst;
  burst.index = next_index_++;
  burst.address = top.o_awaddr;
  burst.length = int(top.o_awlen) + 1;
  burst.address_cycle = bench.cycle();
  const uint64_t last_byte = uint64_t(burst.address & ~uint32_t(kBeatBytes - 1)) + uint64_t(burst.length) * kBeatBytes - 1;
  bench.check(burst.address / kSlotBytes == last_byte / kSlotBytes,
              "burst at 0x%08X with %d beats crosses a 2 KB slot", burst.address, burst.length);
  bench.check(outstanding_.size() < size_t(kMaxOutstanding), "a fifth burst issued (0x%08X) with %zu outstanding",
              burst.address, outstanding_.size());
  burst.error = error_rule_ ? error_rule_(burst) : false;
  outstanding_.push_back(burst);
  burst_count_++;
  if (int(outstanding_.size()) > max_outstanding_seen_) max_outstanding_seen_ = int(outstanding_.size());
}

void AxiMemory::sample_data(Bench &bench) {
  Vlrx_top &top = bench.top();
  const bool valid = top.o_wvalid;
  uint32_t data[4];
  for (int n = 0; n < 4; n++) data[n] = top.o_wdata[n];
  const uint32_t strobe = top.o_wstrb;
  const bool last = top.o_wlast;

  if (w_waiting_) {
    bench.check(valid, "o_wvalid fell before i_wready");
    if (valid) {
      bool same = strobe == w_strobe_ && last == w_last_;
      for (int n = 0; n < 4; n++) same = same && data[n] == w_data_[n];
      bench.check(same, "W payload changed while valid and not ready");
    }
  }
  w_waiting_ = false;
  if (!valid) return;

  if (data_burst_ >= outstanding_.size()) {
    bench.error("o_wvalid for a burst whose address was not issued in an earlier cycle");
    return;
  }
  if (!wready_) {
    w_waiting_ = true;
    w_strobe_ = strobe;
    w_last_ = last;
    for (int n = 0; n < 4; n++) w_data_[n] = data[n];
    return;
  }

  AxiBurst &burst = outstanding_[data_burst_];
  const int beat = burst.beats;
  const bool expect_last = beat == burst.length - 1;
  bench.check(last == expect_last, "o_wlast %d on beat %d of a %d-beat burst at 0x%08X", int(last), beat,
              burst.length, burst.address);
  const uint32_t beat_address = (burst.address & ~uint32_t(kBeatBytes - 1)) + uint32_t(beat) * kBeatBytes;
  if (beat == 0) {
    const uint32_t below = (1u << (burst.address % kBeatBytes)) - 1;
    bench.check((strobe & below) == 0, "first beat strobe 0x%04X covers bytes below the start address 0x%08X",
                strobe, burst.address);
  }

  uint8_t bytes[kBeatBytes];
  for (int lane = 0; lane < kBeatBytes; lane++) bytes[lane] = uint8_t(data[lane / 4] >> (8 * (lane % 4)));
  if (!burst.error) {
    for (int lane = 0; lane < kBeatBytes; lane++) {
      if (strobe >> lane & 1) write8(beat_address + lane, bytes[lane]);
    }
  }
  beat_count_++;
  burst.beats++;
  if (beat_observer_) beat_observer_(beat_address, bytes, uint16_t(strobe), burst);
  if (burst.beats == burst.length) {
    burst.last_beat_cycle = bench.cycle();
    burst.respond_at = bench.cycle() + latency_;
    data_burst_++;
  }
}

void AxiMemory::sample_response(Bench &bench) {
  Vlrx_top &top = bench.top();
  if (!bvalid_ || !top.o_bready) return;
  const AxiBurst burst = outstanding_.front();
  outstanding_.pop_front();
  data_burst_--;
  bvalid_ = false;
  const uint64_t wait = bench.cycle() - burst.last_beat_cycle;
  if (wait > max_response_wait_) max_response_wait_ = wait;
  if (burst.error) error_count_++;
  if (response_observer_) response_observer_(burst, burst.error ? kSlverr : 0);
}
