// Register test at the top level of lrx_top
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "adc_source.h"
#include "apb_driver.h"
#include "axi_memory.h"
#include "bench.h"
#include "register_map.h"

namespace {

constexpr uint64_t kWatchdogCycles = 4000000;
constexpr double kAdcRate = 25.2e6;
constexpr double kRaster = 25000.0;
constexpr int kWordsPerPeriod = 600;
constexpr int kResetCycles = 16;
constexpr int kIrqLatencyLimit = 2;

// Tone test: a channel enabled on silence until its burst detector is warm,
// then a tone inside the channel starts abruptly
constexpr int kToneChannel = 6;
constexpr int kQuietChannel = 11;
constexpr int kToneRaster = -173;
constexpr int kQuietRaster = 302;
constexpr double kToneOffset = 1000.0;
constexpr double kToneAmplitude = 1000.0;
constexpr double kToneAmplitudeB = 30000.0;
constexpr int kWarmPeriods = 130;
constexpr int kDetectPeriods = 60;

uint32_t phase_increment(double hertz) {
  double turns = hertz / kAdcRate;
  turns -= std::floor(turns);
  return uint32_t(uint64_t(std::llround(turns * 4294967296.0)) & 0xFFFFFFFFu);
}

class RegsTest {
 public:
  RegsTest(int argc, char **argv)
      : bench_(argc, argv, "regs", kWatchdogCycles), apb_(bench_), memory_(bench_) {
    bench_.add_agent(&adc_);
    bench_.add_agent(&apb_);
    bench_.add_agent(&memory_);
    adc_.set_generator([this](uint64_t index) { return tone_word(index); });
  }

  int run() {
    power_on();
    reset_values("after the first reset");
    unmapped_addresses();
    read_only_writes();
    read_write_fields();
    refused_writes();
    unaligned_addresses();
    strobed_ring_writes();
    interrupts();
    counters();
    antenna_enables();
    erasure_settings();
    canceller_settings();
    reset_in_transfer(true, false, "in the setup cycle of a write", LRX_DMA_STATUS);
    reset_in_transfer(true, true, "in the access cycle of a write", LRX_ANT_ENABLE);
    reset_in_transfer(false, true, "in the access cycle of a read", LRX_DMA_STATUS);
    reset_in_transfer(true, true, "in the access cycle of a write, ERASURE_CTRL read first", kErasureCtrl);
    reset_in_transfer(false, true, "in the access cycle of a read, CANCEL_STEP read first", kCancelStep);
    bench_.check(memory_.bursts() == 0, "%llu AXI bursts in a test without records",
                 (unsigned long long)memory_.bursts());
    return bench_.finish();
  }

 private:
  // Stimulus

  // The tone on A, and from the start a stronger one on B in the quiet
  // channel, whose B enable stays at its reset value of zero
  AdcWord tone_word(uint64_t index) {
    AdcWord word;
    if (!tone_on_) return word;
    const double angle_b = 2.0 * M_PI * quiet_hertz_ * double(index) / kAdcRate;
    word.b_i = int16_t(std::lround(kToneAmplitudeB * std::cos(angle_b)));
    word.b_q = int16_t(std::lround(kToneAmplitudeB * std::sin(angle_b)));
    if (index < tone_start_) return word;
    const double angle = 2.0 * M_PI * tone_hertz_ * double(index) / kAdcRate;
    word.i = int16_t(std::lround(kToneAmplitude * std::cos(angle)));
    word.q = int16_t(std::lround(kToneAmplitude * std::sin(angle)));
    return word;
  }

  // Release reset so that the first cycle after it carries both an ADC word
  // and the setup cycle of an APB read
  std::shared_ptr<ApbTransfer> release_reset_with_read(uint32_t address) {
    while (adc_.cycles_to_next_word() != 0) bench_.step();
    const uint64_t release = bench_.cycle();
    bench_.set_reset(false);
    auto transfer = apb_.submit(false, address);
    bench_.step();
    apb_.hold_through_reset(false);
    bench_.check(bench_.first_cycle_after_reset(), "reset release bookkeeping");
    bench_.check(transfer->setup_cycle == release, "APB setup not in the first cycle after reset");
    bench_.check(adc_.last_word_cycle() == release, "ADC word not in the first cycle after reset");
    while (!transfer->done) bench_.step();
    bench_.check(!transfer->aborted && !transfer->slverr,
                 "APB read started in the first cycle after reset did not complete cleanly");
    return transfer;
  }

  void reset_shadow() {
    shadow_.clear();
    for (const RegisterSpec &spec : register_map()) {
      for (int copy = 0; copy < spec.count; copy++) shadow_[register_address(spec, copy)] = spec.reset;
    }
  }

  // Every mapped register against its expected value. Counters are read
  // too, which clears them, so callers expect zero counters. A mismatch is
  // reported once and the copy then follows the register, so that one wrong
  // write does not fail every later comparison.
  void check_all(const std::string &when) {
    int mismatches = 0;
    for (const RegisterSpec &spec : register_map()) {
      for (int copy = 0; copy < spec.count; copy++) {
        const uint32_t address = register_address(spec, copy);
        const uint32_t value = apb_.read_ok(address) & spec.mask;
        if (value != shadow_[address]) {
          mismatches++;
          bench_.error("%s: %s[%d] (0x%03X) reads 0x%08X, expected 0x%08X", when.c_str(), spec.name, copy, address,
                       value, shadow_[address]);
          shadow_[address] = value;
        }
      }
    }
    if (!mismatches) bench_.note("%s: all %zu registers as expected", when.c_str(), shadow_.size());
  }

  void expect_irq(bool level, const char *when) {
    int waited = 0;
    while (bool(bench_.top().o_irq) != level && waited <= kIrqLatencyLimit) {
      bench_.step();
      waited++;
    }
    bench_.check(bool(bench_.top().o_irq) == level, "%s: o_irq not %d within %d cycles", when, int(level),
                 kIrqLatencyLimit);
    for (int n = 0; n < 8; n++) {
      bench_.step();
      bench_.check(bool(bench_.top().o_irq) == level, "%s: o_irq did not stay %d", when, int(level));
    }
  }

  // Tests

  void power_on() {
    reset_shadow();
    adc_.start();
    bench_.set_reset(true);
    apb_.hold_through_reset(true);
    auto held = apb_.submit(true, LRX_CHAN_ENABLE, 0xFFFF);
    bench_.step(kResetCycles);
    auto first = release_reset_with_read(LRX_ID);
    bench_.check(held->aborted, "an APB write held through reset completed");
    bench_.check(first->rdata == 0x4C525804u, "ID read in the first cycle after reset returned 0x%08X",
                 first->rdata);
  }

  void reset_values(const char *when) { check_all(when); }

  void unmapped_addresses() {
    int unmapped = 0;
    for (uint32_t address = 0; address < 0x1000; address += 4) {
      if (find_register(address)) {
        bool slverr = false;
        apb_.read(address, &slverr);
        bench_.check(!slverr, "read of mapped address 0x%03X returned PSLVERR", address);
        continue;
      }
      unmapped++;
      bool slverr = false;
      apb_.read(address, &slverr);
      bench_.check(slverr, "read of unmapped address 0x%03X returned no PSLVERR", address);
      slverr = apb_.write(address, uint32_t(bench_.random()));
      bench_.check(slverr, "write to unmapped address 0x%03X returned no PSLVERR", address);
    }
    bench_.note("%d unmapped word addresses checked", unmapped);
    check_all("after writes to unmapped addresses");
  }

  void read_only_writes() {
    for (const RegisterSpec &spec : register_map()) {
      if (spec.access != Access::kReadOnly) continue;
      for (int copy = 0; copy < spec.count; copy++) {
        const uint32_t address = register_address(spec, copy);
        const bool slverr = apb_.write(address, uint32_t(bench_.random()) | 1u);
        bench_.check(!slverr, "write to read-only %s[%d] returned PSLVERR", spec.name, copy);
      }
    }
    // The read-only fields of HDR_ERR, with VALID written as zero
    bench_.check(!apb_.write(LRX_HDR_ERR, 0xFFFFFFFEu), "write to HDR_ERR returned PSLVERR");
    // Ones to clear with nothing set
    bench_.check(!apb_.write(LRX_IRQ_STATUS, 0xFFFFFFFFu), "write to IRQ_STATUS returned PSLVERR");
    bench_.check(!apb_.write(LRX_HDR_ERR, 0xFFFFFFFFu), "write to HDR_ERR returned PSLVERR");
    bench_.check(!apb_.write(kCancelStatus, 0xFFFFFFFFu), "write to CANCEL_STATUS returned PSLVERR");
    check_all("after writes to read-only registers");
  }

  uint32_t field_data(const RegisterSpec &spec, int copy, uint8_t strobe) {
    uint32_t data = uint32_t(bench_.random());
    const std::string name = spec.name;
    if (name == "RING_BASE") return data & ~0x7FFu;
    if (name == "RING_SIZE") return uint32_t(bench_.random() % 9);
    if (name == "RING_FREE") {
      // Stay clear of the refusal rule whichever way the strobes are read:
      // with RING_DONE at zero, 0 and 0x8000 to 0xFFFF are accepted.
      const uint32_t old = shadow_[register_address(spec, copy)];
      data |= 0x8000u;
      if (!(strobe & 2) && old < 0x8000u) data &= ~0xFFu;
      return data;
    }
    return data;
  }

  void write_field(const RegisterSpec &spec, int copy, uint8_t strobe) {
    const uint32_t address = register_address(spec, copy);
    const uint32_t data = field_data(spec, copy, strobe);
    const bool slverr = apb_.write(address, data, strobe);
    bench_.check(!slverr, "write 0x%08X strobe 0x%X to %s[%d] returned PSLVERR", data, strobe, spec.name, copy);
    const uint32_t lanes = strobe_mask(strobe);
    uint32_t expected = ((shadow_[address] & ~lanes) | (data & lanes)) & spec.mask;
    if (address == kErasureCtrl && (strobe & 2)) expected = erasure_max_stored(expected);
    const uint32_t value = apb_.read_ok(address) & spec.mask;
    bench_.check(value == expected, "%s[%d] after write 0x%08X strobe 0x%X reads 0x%08X, expected 0x%08X", spec.name,
                 copy, data, strobe, value, expected);
    shadow_[address] = expected;
    const std::string name = spec.name;
    if (name == "RING_BASE" || name == "RING_SIZE") shadow_[LRX_RING_FREE(copy)] = 0;
  }

  void read_write_fields() {
    const RegisterSpec *dma_ctrl = nullptr;
    int writes = 0;
    for (const RegisterSpec &spec : register_map()) {
      if (spec.access != Access::kReadWrite) continue;
      if (std::string(spec.name) == "DMA_CTRL") {
        dma_ctrl = &spec;
        continue;
      }
      const std::string name = spec.name;
      for (int copy = 0; copy < spec.count; copy++) {
        for (int strobe = 0; strobe < 16; strobe++) {
          // Whether a write that selects no byte of the field still resets
          // the ring indices is an open question, so those writes are left out.
          if (name == "RING_BASE" && strobe == 0) continue;
          if (name == "RING_SIZE" && !(strobe & 1)) continue;
          write_field(spec, copy, uint8_t(strobe));
          writes++;
        }
      }
    }
    for (int strobe = 0; strobe < 16; strobe++) {
      write_field(*dma_ctrl, 0, uint8_t(strobe));
      writes++;
    }
    apb_.write_ok(LRX_DMA_CTRL, 0);
    shadow_[LRX_DMA_CTRL] = 0;
    bench_.note("%d strobed writes to read-write fields", writes);
    check_all("after the read-write field pass");
    bench_.check(!bench_.top().o_irq, "o_irq high with nothing in IRQ_STATUS");
  }

  void expect_refused(uint32_t address, uint32_t data, const char *what) {
    const bool slverr = apb_.write(address, data);
    bench_.check(slverr, "%s: write 0x%08X to 0x%03X returned no PSLVERR", what, data, address);
  }

  void refused_writes() {
    // Make the index reset of a ring write visible in RING_FREE
    for (int channel = 0; channel < 16; channel++) {
      apb_.write_ok(LRX_RING_FREE(channel), 0x8000u + uint32_t(channel));
      shadow_[LRX_RING_FREE(channel)] = 0x8000u + uint32_t(channel);
    }

    for (int channel = 0; channel < 16; channel++) {
      for (int bit = 0; bit < 11; bit++) {
        const uint32_t data = (uint32_t(bench_.random()) & ~0x7FFu) | (1u << bit);
        expect_refused(LRX_RING_BASE(channel), data, "misaligned RING_BASE");
      }
      expect_refused(LRX_RING_BASE(channel), uint32_t(bench_.random()) | 0x7FFu, "misaligned RING_BASE");
      for (uint32_t size = 9; size < 16; size++) expect_refused(LRX_RING_SIZE(channel), size, "RING_SIZE above 8");
    }
    check_all("after refused RING_BASE and RING_SIZE writes");

    // Ring registers while the DMA is enabled
    apb_.write_ok(LRX_DMA_CTRL, 1);
    shadow_[LRX_DMA_CTRL] = 1;
    for (int channel = 0; channel < 16; channel++) {
      expect_refused(LRX_RING_BASE(channel), uint32_t(bench_.random()) & ~0x7FFu, "RING_BASE with the DMA enabled");
      expect_refused(LRX_RING_SIZE(channel), uint32_t(bench_.random() % 9), "RING_SIZE with the DMA enabled");
      const uint32_t free_index = 0x9000u + uint32_t(channel);
      apb_.write_ok(LRX_RING_FREE(channel), free_index);
      shadow_[LRX_RING_FREE(channel)] = free_index;
    }
    check_all("after ring writes with the DMA enabled");
    apb_.write_ok(LRX_DMA_CTRL, 0);
    shadow_[LRX_DMA_CTRL] = 0;

    // RING_FREE may not pass RING_DONE, which is zero here
    for (int channel = 0; channel < 16; channel++) {
      bench_.check(apb_.read_ok(LRX_RING_DONE(channel)) == 0, "RING_DONE[%d] not zero", channel);
      const uint32_t refused[] = {1, 2, 0x4000, 0x7FFF, 1 + uint32_t(bench_.random() % 0x7FFF)};
      for (uint32_t value : refused) expect_refused(LRX_RING_FREE(channel), value, "RING_FREE passing RING_DONE");
    }
    check_all("after refused RING_FREE writes");
    for (int channel = 0; channel < 16; channel++) {
      const uint32_t accepted[] = {0xFFFF, 0x8000, 0};
      for (uint32_t value : accepted) {
        apb_.write_ok(LRX_RING_FREE(channel), value);
        shadow_[LRX_RING_FREE(channel)] = value;
        bench_.check(apb_.read_ok(LRX_RING_FREE(channel)) == value, "RING_FREE[%d] not 0x%04X", channel, value);
      }
    }

    // With the DMA disabled again the ring registers take writes and reset
    // the indices
    apb_.write_ok(LRX_RING_FREE(3), 0x8123);
    apb_.write_ok(LRX_RING_BASE(3), 0x40000000u);
    shadow_[LRX_RING_BASE(3)] = 0x40000000u;
    shadow_[LRX_RING_FREE(3)] = 0;
    apb_.write_ok(LRX_RING_FREE(4), 0x8124);
    apb_.write_ok(LRX_RING_SIZE(4), 8);
    shadow_[LRX_RING_SIZE(4)] = 8;
    shadow_[LRX_RING_FREE(4)] = 0;
    check_all("after ring writes with the DMA disabled");
  }

  // Data that the aligned register would take and that changes it
  uint32_t changing_data(const RegisterSpec &spec, uint32_t current) {
    const std::string name = spec.name;
    if (spec.access == Access::kWriteOneToClear) return 0xFFFFFFFFu;
    if (name == "RING_BASE") return ~current & ~0x7FFu;
    if (name == "RING_SIZE") return (current + 4) % 9;
    if (name == "RING_FREE") return 0x8000u | (~current & 0x7FFFu);
    return ~current;
  }

  static std::string address_list(const std::vector<uint32_t> &addresses) {
    constexpr size_t kShown = 6;
    std::string list;
    for (size_t n = 0; n < addresses.size() && n < kShown; n++) {
      char text[8];
      std::snprintf(text, sizeof text, "%s0x%03X", n ? " " : "", addresses[n]);
      list += text;
    }
    return list;
  }

  // One to three bytes past every single register and past channels 0, 1, 2
  // and 15 of every array
  void unaligned_addresses() {
    const int channels[] = {0, 1, 2, 15};
    std::vector<std::pair<const RegisterSpec *, int>> targets;
    for (const RegisterSpec &spec : register_map()) {
      for (int channel : channels) {
        if (channel < spec.count) targets.emplace_back(&spec, channel);
      }
    }

    // A misdirected ring write would then show as an index reset
    for (int channel : channels) {
      const uint32_t free_index = 0x8100u + uint32_t(channel);
      apb_.write_ok(LRX_RING_FREE(channel), free_index);
      shadow_[LRX_RING_FREE(channel)] = free_index;
    }

    // One error line per kind, naming the first few addresses, so that a
    // decoder that ignores bits 1 to 0 does not use up the error limit here.
    std::vector<uint32_t> read_misses;
    for (const auto &[spec, channel] : targets) {
      const uint32_t address = register_address(*spec, channel);
      for (uint32_t offset = 1; offset < 4; offset++) {
        bool slverr = false;
        apb_.read(address + offset, &slverr);
        if (!slverr) read_misses.push_back(address + offset);
      }
    }
    bench_.check(read_misses.empty(), "%zu of %zu unaligned reads returned no PSLVERR, first %s", read_misses.size(),
                 3 * targets.size(), address_list(read_misses).c_str());

    // Writes run from the top of the map down, so that a misdirected DMA_CTRL
    // enable comes last and cannot refuse the misdirected ring writes.
    std::vector<uint32_t> write_misses;
    for (auto target = targets.rbegin(); target != targets.rend(); ++target) {
      const auto &[spec, channel] = *target;
      const uint32_t address = register_address(*spec, channel);
      const uint32_t data = changing_data(*spec, shadow_[address]);
      for (uint32_t offset = 1; offset < 4; offset++) {
        if (!apb_.write(address + offset, data)) write_misses.push_back(address + offset);
      }
    }
    bench_.check(write_misses.empty(), "%zu of %zu unaligned writes returned no PSLVERR, first %s",
                 write_misses.size(), 3 * targets.size(), address_list(write_misses).c_str());
    bench_.note("%zu unaligned reads and as many writes next to %zu registers", 3 * targets.size(), targets.size());
    check_all("after unaligned accesses");
  }

  // RING_FREE from `start` by a strobed write, judged on the value it leaves
  void free_case(int channel, uint32_t start, uint32_t data, uint8_t strobe, bool refused) {
    const uint32_t address = LRX_RING_FREE(channel);
    apb_.write_ok(address, start);
    const bool slverr = apb_.write(address, data, strobe);
    bench_.check(slverr == refused, "RING_FREE[%d] from 0x%04X, write 0x%08X strobe 0x%X: PSLVERR %d, expected %d",
                 channel, start, data, strobe, int(slverr), int(refused));
    const uint32_t lanes = strobe_mask(strobe);
    const uint32_t expected = refused ? start : ((start & ~lanes) | (data & lanes)) & LRX_RING_FREE_INDEX_MASK;
    const uint32_t value = apb_.read_ok(address);
    bench_.check(value == expected,
                 "RING_FREE[%d] from 0x%04X after write 0x%08X strobe 0x%X reads 0x%04X, expected 0x%04X", channel,
                 start, data, strobe, value, expected);
    shadow_[address] = expected;
  }

  void expect_ring_write(uint32_t address, uint32_t data, uint8_t strobe, bool refused, const char *what) {
    const bool slverr = apb_.write(address, data, strobe);
    bench_.check(slverr == refused, "%s: write 0x%08X strobe 0x%X to 0x%03X, PSLVERR %d, expected %d", what, data,
                 strobe, address, int(slverr), int(refused));
  }

  // Strobed ring writes. RING_FREE is judged on the value after the write,
  // RING_BASE and RING_SIZE on the data as driven. RING_DONE is zero here.
  void strobed_ring_writes() {
    free_case(0, 0x8005, 0x00000000u, 0x2, true);
    free_case(0, 0x0000, 0x00000100u, 0x1, false);
    free_case(0, 0x8005, 0x00000007u, 0x1, false);
    free_case(0, 0x0000, 0x00008005u, 0x1, true);
    free_case(0, 0x8005, 0x00000009u, 0xC, false);
    free_case(0, 0x0000, 0x00000001u, 0x0, false);
    free_case(0, 0xFF00, 0x00007F80u, 0x2, true);
    free_case(9, 0x8005, 0x00000000u, 0x2, true);
    free_case(9, 0x0000, 0x00000100u, 0x1, false);

    // Driven data out of range, whatever the strobes
    constexpr int kChannel = 6;
    const uint32_t base = LRX_RING_BASE(kChannel);
    const uint32_t size = LRX_RING_SIZE(kChannel);
    const uint32_t free_index = LRX_RING_FREE(kChannel);
    apb_.write_ok(base, 0x40000800u);
    apb_.write_ok(size, 5);
    apb_.write_ok(free_index, 0x8123);
    expect_ring_write(base, 0x40010004u, 0xC, true, "unaligned RING_BASE, low bytes off");
    expect_ring_write(base, 0x00000400u, 0x0, true, "unaligned RING_BASE, no strobe");
    expect_ring_write(base, 0x7FFFFC01u, 0x8, true, "unaligned RING_BASE, byte 3 alone");
    expect_ring_write(size, 0x00000009u, 0x2, true, "RING_SIZE of 9, byte 1 alone");
    expect_ring_write(size, 0x00000103u, 0x1, true, "RING_SIZE of 0x103, byte 0 alone");
    expect_ring_write(size, 0x0000000Cu, 0x0, true, "RING_SIZE of 12, no strobe");
    expect_ring(kChannel, 0x40000800u, 5, 0x8123, "after refused strobed writes");

    // Legal driven data, part of it strobed
    expect_ring_write(base, 0x5A010000u, 0x8, false, "RING_BASE, byte 3 alone");
    expect_ring(kChannel, 0x5A000800u, 5, 0, "after a RING_BASE write of byte 3");
    apb_.write_ok(free_index, 0x8123);
    expect_ring_write(size, 0x00000007u, 0x1, false, "RING_SIZE of 7, byte 0 alone");
    expect_ring(kChannel, 0x5A000800u, 7, 0, "after a RING_SIZE write of byte 0");
    expect_ring_write(size, 0x00000002u, 0x2, false, "RING_SIZE of 2, byte 1 alone");
    bench_.check(apb_.read_ok(size) == 7, "RING_SIZE[%d] changed by a write without byte 0", kChannel);

    // Whether a write that selects no byte of the field resets the indices
    // is open, so RING_FREE is taken as read.
    shadow_[base] = 0x5A000800u;
    shadow_[size] = 7;
    shadow_[free_index] = apb_.read_ok(free_index);
  }

  void expect_ring(int channel, uint32_t base, uint32_t size, uint32_t free_index, const char *when) {
    const uint32_t values[] = {apb_.read_ok(LRX_RING_BASE(channel)), apb_.read_ok(LRX_RING_SIZE(channel)),
                               apb_.read_ok(LRX_RING_FREE(channel))};
    bench_.check(values[0] == base && values[1] == size && values[2] == free_index,
                 "ring %d %s: RING_BASE 0x%08X, RING_SIZE %u, RING_FREE 0x%04X, expected 0x%08X, %u, 0x%04X", channel,
                 when, values[0], values[1], values[2], base, size, free_index);
  }

  // Cycle of the next paced ADC word, at least `margin` cycles ahead
  uint64_t next_paced_word(int margin) {
    while (adc_.cycles_to_next_word() < margin) bench_.step();
    return bench_.cycle() + uint64_t(adc_.cycles_to_next_word());
  }

  // An ADC word 5 cycles after a paced one, with IRQ_STATUS read back to back
  // around it. Returns the setup cycle of the first read that shows the
  // overrun, relative to the early word.
  int overrun_seen_after(int offset) {
    constexpr int kSpacing = 5;
    constexpr int kReads = 20;
    apb_.write_ok(LRX_IRQ_STATUS, LRX_IRQ_STATUS_INPUT_OVERRUN_MASK);
    bench_.check(apb_.read_ok(LRX_IRQ_STATUS) == 0, "IRQ_STATUS not clear before the overrun");
    const uint64_t early = next_paced_word(12) + kSpacing;
    adc_.inject_early(kSpacing);
    while (bench_.cycle() < early - 6 + uint64_t(offset)) bench_.step();
    std::vector<std::shared_ptr<ApbTransfer>> reads;
    for (int n = 0; n < kReads; n++) reads.push_back(apb_.submit(false, LRX_IRQ_STATUS));
    apb_.wait_idle();
    bench_.check(!adc_.early_cycles().empty() && adc_.early_cycles().back() == early,
                 "early ADC word not at the planned cycle");
    for (const auto &read : reads) {
      if (read->rdata & LRX_IRQ_STATUS_INPUT_OVERRUN_MASK) {
        bench_.check((read->rdata & 0xFu) == LRX_IRQ_STATUS_INPUT_OVERRUN_MASK,
                     "IRQ_STATUS 0x%X, only INPUT_OVERRUN expected", read->rdata);
        return int(int64_t(read->setup_cycle) - int64_t(early));
      }
    }
    bench_.error("INPUT_OVERRUN not set within %d cycles of an ADC word 5 cycles after the previous one",
                 2 * kReads - 6);
    return -1000;
  }

  // W1C write whose access cycle is `delta` cycles from the first cycle in
  // which the overrun event is visible
  void clear_against_event(int latency, int delta, bool expect_set) {
    constexpr int kSpacing = 6;
    apb_.write_ok(LRX_IRQ_STATUS, LRX_IRQ_STATUS_INPUT_OVERRUN_MASK);
    bench_.check(apb_.read_ok(LRX_IRQ_STATUS) == 0, "IRQ_STATUS not clear before the overrun");
    const uint64_t early = next_paced_word(12) + kSpacing;
    adc_.inject_early(kSpacing);
    const uint64_t visible = early + uint64_t(latency);
    const uint64_t setup = visible + uint64_t(int64_t(delta)) - 1;
    while (bench_.cycle() < setup) bench_.step();
    auto clear = apb_.submit(true, LRX_IRQ_STATUS, LRX_IRQ_STATUS_INPUT_OVERRUN_MASK);
    apb_.wait_idle();
    bench_.check(clear->complete_cycle == visible + uint64_t(int64_t(delta)), "W1C write not at the planned cycle");
    bench_.step(4);
    const bool set = apb_.read_ok(LRX_IRQ_STATUS) & LRX_IRQ_STATUS_INPUT_OVERRUN_MASK;
    bench_.check(set == expect_set,
                 "W1C of INPUT_OVERRUN with its access cycle %d cycles from the event: bit %s, expected %s", delta,
                 set ? "set" : "clear", expect_set ? "set" : "clear");
  }

  void interrupts() {
    apb_.write_ok(LRX_IRQ_ENABLE, 0);
    shadow_[LRX_IRQ_ENABLE] = 0;

    // Where the overrun becomes visible, from two read grids one cycle apart
    const int seen_even = overrun_seen_after(0);
    const int seen_odd = overrun_seen_after(1);
    const int latency = std::min(seen_even, seen_odd);
    bench_.check(std::abs(seen_even - seen_odd) == 1, "overrun latency not consistent: %d and %d", seen_even,
                 seen_odd);
    bench_.note("INPUT_OVERRUN visible %d cycles after the early ADC word", latency);
    bench_.check(!bench_.top().o_irq, "o_irq high with IRQ_ENABLE zero");

    // Enable mask and o_irq
    apb_.write_ok(LRX_IRQ_ENABLE, LRX_IRQ_STATUS_HEADER_ERROR_MASK | LRX_IRQ_STATUS_BUS_ERROR_MASK |
                                      LRX_IRQ_STATUS_RECORDS_MASK);
    expect_irq(false, "INPUT_OVERRUN set, its enable clear");
    apb_.write_ok(LRX_IRQ_ENABLE, LRX_IRQ_STATUS_INPUT_OVERRUN_MASK);
    expect_irq(true, "INPUT_OVERRUN set and enabled");

    // Write one to clear, byte by byte
    apb_.write_ok(LRX_IRQ_STATUS, LRX_IRQ_STATUS_INPUT_OVERRUN_MASK, 0xE);
    bench_.check(apb_.read_ok(LRX_IRQ_STATUS) == LRX_IRQ_STATUS_INPUT_OVERRUN_MASK,
                 "W1C without byte 0 strobed cleared INPUT_OVERRUN");
    apb_.write_ok(LRX_IRQ_STATUS, ~LRX_IRQ_STATUS_INPUT_OVERRUN_MASK);
    bench_.check(apb_.read_ok(LRX_IRQ_STATUS) == LRX_IRQ_STATUS_INPUT_OVERRUN_MASK,
                 "writing zero to INPUT_OVERRUN cleared it");
    expect_irq(true, "INPUT_OVERRUN still set");
    apb_.write_ok(LRX_IRQ_STATUS, LRX_IRQ_STATUS_INPUT_OVERRUN_MASK, 0x1);
    bench_.check(apb_.read_ok(LRX_IRQ_STATUS) == 0, "W1C did not clear INPUT_OVERRUN");
    expect_irq(false, "INPUT_OVERRUN cleared");

    // A new event in the cycle of the clear wins
    if (latency > 0) {
      clear_against_event(latency, -2, true);
      clear_against_event(latency, -1, true);
      clear_against_event(latency, 0, false);
    }

    apb_.write_ok(LRX_IRQ_STATUS, 0xF);
    apb_.write_ok(LRX_IRQ_ENABLE, 0);
    expect_irq(false, "all clear");
    check_all("after the interrupt checks");
  }

  void counters() {
    // Channels start from a cleared state only on a rising enable. Antenna B
    // stays disabled at its reset value.
    apb_.write_ok(LRX_CHAN_ENABLE, 0);
    apb_.write_ok(LRX_ANT_ENABLE, 0x0000FFFFu);
    shadow_[LRX_ANT_ENABLE] = 0x0000FFFFu;

    // The field pass left the detector settings at random values, under which
    // the tone may never clear the ramp threshold. A ramp delta of 0x800 lets
    // the tone fire on its channel and keeps its leak into the quiet channel,
    // whose floor is 0 on zero words, below the threshold.
    const std::pair<uint32_t, uint32_t> detector_settings[] = {
        {LRX_RAMP_DELTA, 0x800u},      {LRX_SQUELCH_OPEN, 0x1000u}, {LRX_SQUELCH_CLOSE, 0xE00u},
        {LRX_SQUELCH_HANG, 16u},       {LRX_BRIDGE_TIME, 256u},     {LRX_NOISE_SHIFT, 8u},
    };
    for (const auto &[address, value] : detector_settings) {
      apb_.write_ok(address, value);
      shadow_[address] = value;
    }
    // No channel may become a victim of the canceller with the random
    // settings of the field pass
    for (int channel = 0; channel < 16; channel++) {
      apb_.write_ok(kCancelCtrl + uint32_t(channel) * kCancelCtrlStride, 0);
      shadow_[kCancelCtrl + uint32_t(channel) * kCancelCtrlStride] = 0;
    }
    apb_.write_ok(kCancelStep, kCancelStepReset);
    shadow_[kCancelStep] = kCancelStepReset;
    apb_.write_ok(LRX_PHASE_INC(kToneChannel), phase_increment(kToneRaster * kRaster));
    apb_.write_ok(LRX_PHASE_INC(kQuietChannel), phase_increment(kQuietRaster * kRaster));
    shadow_[LRX_PHASE_INC(kToneChannel)] = phase_increment(kToneRaster * kRaster);
    shadow_[LRX_PHASE_INC(kQuietChannel)] = phase_increment(kQuietRaster * kRaster);
    for (const RegisterSpec &spec : register_map()) {
      if (spec.access != Access::kReadToClear) continue;
      for (int copy = 0; copy < spec.count; copy++) apb_.read_ok(register_address(spec, copy));
    }

    tone_hertz_ = kToneRaster * kRaster + kToneOffset;
    quiet_hertz_ = kQuietRaster * kRaster + kToneOffset;
    tone_start_ = adc_.words_sent() + uint64_t(kWarmPeriods) * kWordsPerPeriod;
    tone_on_ = true;
    const uint32_t enable = (1u << kToneChannel) | (1u << kQuietChannel);
    apb_.write_ok(LRX_CHAN_ENABLE, enable);
    shadow_[LRX_CHAN_ENABLE] = enable;
    while (adc_.words_sent() < tone_start_) bench_.step(1000);
    bench_.check(apb_.read_ok(LRX_CNT_BURSTS(kToneChannel)) == 0, "burst counted on channel %d before its tone",
                 kToneChannel);
    bench_.step(uint64_t(kDetectPeriods) * kWordsPerPeriod * 100 / 7);

    // Unaligned reads of the counter are refused and keep its count
    for (uint32_t offset = 1; offset < 4; offset++) {
      bool slverr = false;
      apb_.read(LRX_CNT_BURSTS(kToneChannel) + offset, &slverr);
      bench_.check(slverr, "read of 0x%03X, %u past CNT_BURSTS[%d], returned no PSLVERR",
                   LRX_CNT_BURSTS(kToneChannel) + offset, offset, kToneChannel);
    }
    const uint32_t bursts = apb_.read_ok(LRX_CNT_BURSTS(kToneChannel));
    const uint32_t again = apb_.read_ok(LRX_CNT_BURSTS(kToneChannel));
    bench_.note("CNT_BURSTS[%d] read %u, then %u", kToneChannel, bursts, again);
    bench_.check(bursts == 1, "CNT_BURSTS[%d] is %u after one tone onset and three unaligned reads, expected 1",
                 kToneChannel, bursts);
    bench_.check(again == 0, "CNT_BURSTS[%d] is %u on the read after a read", kToneChannel, again);
    for (int channel = 0; channel < 16; channel++) {
      if (channel == kToneChannel) continue;
      for (const RegisterSpec &spec : register_map()) {
        if (spec.access != Access::kReadToClear) continue;
        const uint32_t value = apb_.read_ok(register_address(spec, channel));
        bench_.check(value == 0, "%s[%d] is %u, no event on that channel", spec.name, channel, value);
      }
    }

    tone_on_ = false;
    apb_.write_ok(LRX_CHAN_ENABLE, 0);
    shadow_[LRX_CHAN_ENABLE] = 0;
    bench_.step(100);
    for (const RegisterSpec &spec : register_map()) {
      if (spec.access == Access::kReadToClear) apb_.read_ok(register_address(spec, kToneChannel));
    }
    bench_.check(apb_.read_ok(LRX_DMA_STATUS) == 1, "DMA_STATUS.IDLE clear without records");
    bench_.check(!(apb_.read_ok(LRX_IRQ_STATUS) & LRX_IRQ_STATUS_INPUT_OVERRUN_MASK),
                 "INPUT_OVERRUN set by a paced ADC stream");
  }

  // ANT_ENABLE fields apart and together, and the read of a channel's
  // enables never depends on CHAN_ENABLE
  void antenna_enables() {
    const uint32_t patterns[] = {0x00000000u, 0xFFFFFFFFu, 0xFFFF0000u, 0x0000FFFFu, 0x5A5AA5A5u, 0x00010002u};
    for (uint32_t chan_enable : {0x0000u, 0xFFFFu}) {
      apb_.write_ok(LRX_CHAN_ENABLE, chan_enable);
      shadow_[LRX_CHAN_ENABLE] = chan_enable;
      for (uint32_t value : patterns) {
        apb_.write_ok(LRX_ANT_ENABLE, value);
        const uint32_t read = apb_.read_ok(LRX_ANT_ENABLE);
        bench_.check(read == value, "ANT_ENABLE reads 0x%08X after writing 0x%08X with CHAN_ENABLE 0x%04X", read,
                     value, chan_enable);
        shadow_[LRX_ANT_ENABLE] = value;
      }
    }
    apb_.write_ok(LRX_CHAN_ENABLE, 0);
    shadow_[LRX_CHAN_ENABLE] = 0;
    check_all("after the ANT_ENABLE writes");
  }

  // ERASURE_CTRL field by field: every MAX value with its clamp, every
  // threshold, the enable, and a write without byte 1 that keeps MAX
  void erasure_settings() {
    constexpr uint32_t kFields = kErasureEnable | kErasureThreshold | kErasureMax;
    for (uint32_t max = 0; max < 8; max++) {
      const uint32_t data = (max << kErasureMaxShift) | ((max * 2 + 1) << kErasureThresholdShift) | (max & 1);
      apb_.write_ok(kErasureCtrl, data | 0xFFFFF800u);
      const uint32_t expected = erasure_max_stored(data);
      const uint32_t value = apb_.read_ok(kErasureCtrl) & kFields;
      bench_.check(value == expected, "ERASURE_CTRL reads 0x%08X after writing MAX %u, expected 0x%08X", value, max,
                   expected);
    }
    for (uint32_t threshold = 0; threshold < 16; threshold++) {
      const uint32_t data = (threshold << kErasureThresholdShift) | (3u << kErasureMaxShift) | (threshold >> 3);
      apb_.write_ok(kErasureCtrl, data);
      const uint32_t value = apb_.read_ok(kErasureCtrl) & kFields;
      bench_.check(value == data, "ERASURE_CTRL reads 0x%08X after writing 0x%08X", value, data);
    }
    apb_.write_ok(kErasureCtrl, 0);
    uint32_t value = apb_.read_ok(kErasureCtrl) & kFields;
    bench_.check(value == (1u << kErasureMaxShift),
                 "ERASURE_CTRL after writing zero reads 0x%08X, expected MAX 1 and the rest zero", value);
    apb_.write_ok(kErasureCtrl, 0x7F1u, 0xD);
    value = apb_.read_ok(kErasureCtrl) & kFields;
    bench_.check(value == 0x1F1u, "a write without byte 1 changed MAX (0x%08X)", value);
    apb_.write_ok(kErasureCtrl, 0x000u, 0x2);
    value = apb_.read_ok(kErasureCtrl) & kFields;
    bench_.check(value == 0x1F1u, "a write of MAX 0 in byte 1 alone left 0x%08X, expected MAX 1", value);
    apb_.write_ok(kErasureCtrl, kErasureCtrlReset);
    shadow_[kErasureCtrl] = kErasureCtrlReset;
    check_all("after the ERASURE_CTRL writes");
  }

  // CANCEL_CTRL of every channel with its own value, every step size in both
  // CANCEL_STEP fields, and CANCEL_STATUS clears with nothing set. A
  // saturation cannot be raised from the ports, so setting and clearing the
  // status bits is checked in the register block's own bench.
  void canceller_settings() {
    auto control_address = [](int channel) { return kCancelCtrl + uint32_t(channel) * kCancelCtrlStride; };
    auto control_value = [](int channel) {
      return (uint32_t((channel * 5 + 3) & 15) << kCancelSourceShift) | uint32_t(channel % 3 == 1);
    };
    for (int channel = 0; channel < 16; channel++) {
      apb_.write_ok(control_address(channel), control_value(channel) | 0x5A5A5A0Eu);
    }
    for (int channel = 0; channel < 16; channel++) {
      const uint32_t value = apb_.read_ok(control_address(channel));
      bench_.check(value == control_value(channel), "CANCEL_CTRL[%d] reads 0x%08X, expected 0x%08X", channel, value,
                   control_value(channel));
      shadow_[control_address(channel)] = control_value(channel);
    }
    apb_.write_ok(control_address(7), kCancelEnable | kCancelSource, 0xE);
    bench_.check(apb_.read_ok(control_address(7)) == control_value(7), "a write without byte 0 changed CANCEL_CTRL[7]");
    check_all("after the CANCEL_CTRL writes");

    for (uint32_t step = 0; step < 32; step++) {
      const uint32_t data = step | ((31 - step) << kCancelSlowShift);
      apb_.write_ok(kCancelStep, data | 0xE0E0E0E0u);
      const uint32_t value = apb_.read_ok(kCancelStep);
      bench_.check(value == data, "CANCEL_STEP reads 0x%08X after writing FAST %u and SLOW %u", value, step, 31 - step);
    }
    apb_.write_ok(kCancelStep, 0x00000A0Cu, 0x2);
    uint32_t value = apb_.read_ok(kCancelStep);
    bench_.check(value == 0x00000A1Fu, "CANCEL_STEP reads 0x%08X after a write of byte 1 alone, expected 0x00000A1F",
                 value);
    apb_.write_ok(kCancelStep, 0x0000000Cu, 0x1);
    value = apb_.read_ok(kCancelStep);
    bench_.check(value == 0x00000A0Cu, "CANCEL_STEP reads 0x%08X after a write of byte 0 alone, expected 0x00000A0C",
                 value);
    apb_.write_ok(kCancelStep, kCancelStepReset);
    shadow_[kCancelStep] = kCancelStepReset;

    for (int strobe = 0; strobe < 16; strobe++) {
      apb_.write_ok(kCancelStatus, 0xFFFFFFFFu, uint8_t(strobe));
      value = apb_.read_ok(kCancelStatus);
      bench_.check(value == 0, "CANCEL_STATUS reads 0x%08X after a clear with strobe 0x%X and nothing set", value,
                   strobe);
    }
    check_all("after the canceller settings");
  }

  void reset_in_transfer(bool write, bool in_access, const char *where, uint32_t first_read) {
    // Leave state that reset must clear: settings, an interrupt, a pending overrun
    apb_.write_ok(kErasureCtrl, 0x3F1u);
    apb_.write_ok(LRX_RAMP_DELTA, 0x1357);
    apb_.write_ok(LRX_ANT_ENABLE, 0xA5C3005Au);
    apb_.write_ok(LRX_PHASE_INC(9), 0x12345678u);
    apb_.write_ok(kCancelStep, 0x1F1Fu);
    apb_.write_ok(kCancelCtrl + 12 * kCancelCtrlStride, kCancelEnable | kCancelSource);
    apb_.write_ok(LRX_RING_SIZE(2), 5);
    apb_.write_ok(LRX_IRQ_ENABLE, LRX_IRQ_STATUS_INPUT_OVERRUN_MASK);
    next_paced_word(12);
    adc_.inject_early(7);
    bench_.step(40);
    expect_irq(true, "overrun before the reset");

    apb_.hold_through_reset(true);
    std::shared_ptr<ApbTransfer> transfer;
    if (write) {
      transfer = apb_.submit(true, LRX_CHAN_ENABLE, 0x00FF);
    } else {
      transfer = apb_.submit(false, LRX_ID);
    }
    if (in_access) bench_.step();
    bench_.set_reset(true);
    bench_.step(kResetCycles);
    auto first = release_reset_with_read(first_read);
    if (first_read == LRX_ANT_ENABLE) {
      bench_.check(first->rdata == 0x0000FFFFu, "ANT_ENABLE read in the first cycle after reset returned 0x%08X",
                   first->rdata);
    }
    if (first_read == kErasureCtrl) {
      bench_.check(first->rdata == kErasureCtrlReset,
                   "ERASURE_CTRL read in the first cycle after reset returned 0x%08X", first->rdata);
    }
    if (first_read == kCancelStep) {
      bench_.check(first->rdata == kCancelStepReset, "CANCEL_STEP read in the first cycle after reset returned 0x%08X",
                   first->rdata);
    }
    bench_.check(transfer->aborted, "APB transfer caught by a reset %s completed", where);
    reset_shadow();
    check_all(std::string("after a reset ") + where);
    bench_.check(!bench_.top().o_irq, "o_irq high after reset");
  }

  Bench bench_;
  AdcSource adc_;
  ApbDriver apb_;
  AxiMemory memory_;
  std::map<uint32_t, uint32_t> shadow_;

  bool tone_on_ = false;
  uint64_t tone_start_ = 0;
  double tone_hertz_ = 0.0;
  double quiet_hertz_ = 0.0;
};

}  // namespace

int main(int argc, char **argv) {
  RegsTest test(argc, argv);
  return test.run();
}
