// Host software model: rings, records and the slot ownership rule
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_memory.h"
#include "bench.h"

struct Record {
  int channel = 0;  // ring the record was found in
  uint16_t ring_index = 0;
  uint64_t found_cycle = 0;
  uint64_t answered_cycle = 0;  // header write response

  // Header fields, in layout order
  uint64_t time_stamp = 0;
  uint16_t length = 0;
  uint8_t frame_type = 0;      // byte 10 bits 3:0
  uint8_t weight_shift = 0;    // byte 10 bits 6:4
  uint8_t shifted = 0;         // byte 10 bit 7, 1 is B
  uint8_t frame_sequence = 0;
  uint8_t channel_field = 0;   // byte 12 bits 3:0
  uint8_t antennas = 0;        // byte 12 bits 5:4, bit 0 A
  uint8_t channel_spare = 0;   // byte 12 bits 7:6
  uint8_t status = 0;
  uint16_t power[2] = {};      // A at offset 14, B at offset 26
  uint16_t timing = 0;
  int16_t frequency = 0;
  uint16_t corrected_bytes = 0;
  uint16_t failed_codewords = 0;
  uint16_t payload_bytes = 0;
  uint32_t sequence = 0;

  std::array<uint8_t, 32> header{};
  std::vector<uint8_t> payload;

  int close_status() const { return status & 3; }
  bool data_error() const { return status >> 2 & 1; }
  bool failed_codeword() const { return status >> 3 & 1; }
  std::string describe() const;
};

// A completed slot whose sequence word was not the expected number
struct FailedSlot {
  int channel = 0;
  uint16_t ring_index = 0;
  uint32_t expected_sequence = 0;
  uint32_t found_sequence = 0;
};

class Host {
 public:
  static constexpr int kChannels = 16;
  static constexpr uint32_t kSlotBytes = 2048;
  static constexpr int kHeaderBytes = 32;
  static constexpr int kSequenceOffset = 28;
  static constexpr int kCodewordData = 249;

  Host(Bench &bench, ApbDriver &apb, AxiMemory &memory);

  // Program a ring while the DMA is disabled. Clears the sequence word of
  // every slot first, as software must after a reset.
  void setup_ring(int channel, uint32_t base, int log2_slots);
  void enable_dma(bool enable);

  // After a reset of the block: sequence numbers restart at 1, indices are
  // zero, and every slot's sequence word must be cleared before the DMA is
  // enabled again (Interface specification, section Reset)
  void block_reset();

  // One pass of the software loop over every configured ring. Returns the
  // number of slots consumed.
  int poll();
  int poll_channel(int channel);

  // Slow software. Consumed slots are handed back with RING_FREE only once
  // they have been held for the delay, and not at all while a channel is held.
  void set_free_delay(uint64_t cycles) { free_delay_ = cycles; }
  void hold(int channel, bool held) { rings_[channel].held = held; }
  // Every RING_FREE write, for a model that tracks the ring room
  void set_free_observer(std::function<void(int, uint16_t)> observer) { free_observer_ = std::move(observer); }

  // Check of every beat the memory stores: inside a ring, never in a slot the
  // host owns, never in a slot whose record is already complete
  void observe_beat(uint32_t address, uint16_t strobe);

  const std::vector<Record> &records(int channel) const { return rings_[channel].records; }
  std::vector<Record> all_records() const;
  const std::vector<FailedSlot> &failed_slots() const { return failed_slots_; }
  void forget_records();
  uint32_t expected_sequence(int channel) const { return rings_[channel].expected_sequence; }

 private:
  struct Ring {
    bool configured = false;
    uint32_t base = 0;
    int log2_slots = 0;
    uint16_t free_index = 0;  // last value written to RING_FREE
    uint16_t done_seen = 0;   // last RING_DONE read
    uint32_t expected_sequence = 1;
    bool held = false;
    uint64_t consumed_cycle = 0;  // oldest consumed slot not yet freed
    std::vector<bool> sealed;
    std::vector<uint64_t> answered;  // header response cycle per slot  // record complete in memory, not yet freed
    std::vector<Record> records;
    uint32_t slots() const { return 1u << log2_slots; }
    uint64_t slot_address(uint32_t index) const { return base + uint64_t(index % slots()) * kSlotBytes; }
  };

  Record parse(int channel, uint16_t index);
  void free_slots(int channel);
  void observe_response(const AxiBurst &burst);
  static uint32_t next_sequence(uint32_t sequence) { return sequence == 0xFFFFFFFFu ? 1 : sequence + 1; }

  Bench &bench_;
  ApbDriver &apb_;
  AxiMemory &memory_;
  std::array<Ring, kChannels> rings_;
  std::vector<FailedSlot> failed_slots_;
  uint64_t free_delay_ = 0;
  std::function<void(int, uint16_t)> free_observer_;
};
