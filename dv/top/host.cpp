#include "host.h"

#include <cstdio>

#include "lrx_regs.h"

std::string Record::describe() const {
  char text[360];
  std::snprintf(text, sizeof text,
                "ch %d idx %u seq %u: ts 0x%016llX len %u type %u fseq %u chan %u antennas %u shift %u%s "
                "status 0x%02X power %u/%u timing %u freq %d corrected %u failed 0x%04X bytes %u",
                channel, ring_index, sequence, (unsigned long long)time_stamp, length, frame_type, frame_sequence,
                channel_field, antennas, weight_shift, shifted ? " on B" : "", status, power[0], power[1], timing,
                frequency, corrected_bytes, failed_codewords, payload_bytes);
  return text;
}

Host::Host(Bench &bench, ApbDriver &apb, AxiMemory &memory) : bench_(bench), apb_(apb), memory_(memory) {
  memory_.set_beat_observer([this](uint32_t address, const uint8_t *, uint16_t strobe, const AxiBurst &) {
    observe_beat(address, strobe);
  });
  memory_.set_response_observer([this](const AxiBurst &burst, int) { observe_response(burst); });
}

void Host::setup_ring(int channel, uint32_t base, int log2_slots) {
  Ring &ring = rings_[channel];
  ring.configured = true;
  ring.base = base;
  ring.log2_slots = log2_slots;
  ring.free_index = 0;
  ring.done_seen = 0;
  ring.sealed.assign(ring.slots(), false);
  ring.answered.assign(ring.slots(), 0);
  for (uint32_t slot = 0; slot < ring.slots(); slot++) {
    memory_.write32(ring.slot_address(slot) + kSequenceOffset, 0);
  }

  apb_.write_ok(LRX_RING_BASE(channel), base);
  apb_.write_ok(LRX_RING_SIZE(channel), uint32_t(log2_slots));
  bench_.check(apb_.read_ok(LRX_RING_FREE(channel)) == 0 && apb_.read_ok(LRX_RING_ALLOC(channel)) == 0 &&
                   apb_.read_ok(LRX_RING_DONE(channel)) == 0,
               "ring %d indices are not zero after RING_BASE and RING_SIZE were written", channel);
}

void Host::enable_dma(bool enable) { apb_.write_ok(LRX_DMA_CTRL, enable ? 1 : 0); }

void Host::block_reset() {
  for (Ring &ring : rings_) {
    ring.configured = false;
    ring.free_index = 0;
    ring.done_seen = 0;
    ring.expected_sequence = 1;
    ring.held = false;
    ring.sealed.assign(ring.sealed.size(), false);
  }
}

std::vector<Record> Host::all_records() const {
  std::vector<Record> all;
  for (const Ring &ring : rings_) all.insert(all.end(), ring.records.begin(), ring.records.end());
  return all;
}

void Host::forget_records() {
  for (Ring &ring : rings_) ring.records.clear();
  failed_slots_.clear();
}

int Host::poll() {
  int consumed = 0;
  for (int channel = 0; channel < kChannels; channel++) {
    if (rings_[channel].configured) consumed += poll_channel(channel);
  }
  return consumed;
}

int Host::poll_channel(int channel) {
  Ring &ring = rings_[channel];
  const uint16_t done = uint16_t(apb_.read_ok(LRX_RING_DONE(channel)));
  const uint16_t alloc = uint16_t(apb_.read_ok(LRX_RING_ALLOC(channel)));
  const uint16_t completed = uint16_t(done - ring.free_index);
  const uint16_t allocated = uint16_t(alloc - ring.free_index);
  bench_.check(uint16_t(done - ring.done_seen) <= ring.slots() && completed <= allocated &&
                   allocated <= ring.slots(),
               "ring %d indices out of order: free %u done %u (seen %u) alloc %u, %u slots", channel,
               ring.free_index, done, ring.done_seen, alloc, ring.slots());

  int consumed = 0;
  while (ring.done_seen != done) {
    const uint16_t index = ring.done_seen;
    const uint64_t slot = ring.slot_address(index);
    const uint32_t sequence = memory_.read32(slot + kSequenceOffset);
    if (sequence == ring.expected_sequence) {
      ring.records.push_back(parse(channel, index));
    } else {
      FailedSlot failed;
      failed.channel = channel;
      failed.ring_index = index;
      failed.expected_sequence = ring.expected_sequence;
      failed.found_sequence = sequence;
      failed_slots_.push_back(failed);
      bench_.note("ring %d index %u: sequence word 0x%08X, expected %u, slot counted as failed", channel, index,
                  sequence, ring.expected_sequence);
    }
    ring.expected_sequence = next_sequence(ring.expected_sequence);
    memory_.write32(slot + kSequenceOffset, 0);
    ring.done_seen++;
    consumed++;
  }

  if (consumed && ring.free_index == uint16_t(done - consumed)) ring.consumed_cycle = bench_.cycle();
  free_slots(channel);
  return consumed;
}

void Host::free_slots(int channel) {
  Ring &ring = rings_[channel];
  if (ring.free_index == ring.done_seen || ring.held || bench_.cycle() - ring.consumed_cycle < free_delay_) return;
  apb_.write_ok(LRX_RING_FREE(channel), ring.done_seen);
  if (free_observer_) free_observer_(channel, ring.done_seen);
  for (uint16_t index = ring.free_index; index != ring.done_seen; index++) ring.sealed[index % ring.slots()] = false;
  ring.free_index = ring.done_seen;
}

void Host::observe_response(const AxiBurst &burst) {
  if (burst.length != 2) return;
  for (Ring &ring : rings_) {
    if (!ring.configured || burst.address < ring.base ||
        uint64_t(burst.address) >= uint64_t(ring.base) + uint64_t(ring.slots()) * kSlotBytes) {
      continue;
    }
    const uint32_t offset = (burst.address - ring.base) % kSlotBytes;
    if (offset == 0) ring.answered[(burst.address - ring.base) / kSlotBytes] = bench_.cycle();
    return;
  }
}

Record Host::parse(int channel, uint16_t index) {
  const Ring &ring = rings_[channel];
  const uint64_t slot = ring.slot_address(index);
  Record record;
  record.channel = channel;
  record.ring_index = index;
  record.found_cycle = bench_.cycle();
  record.answered_cycle = ring.answered[index % ring.slots()];
  auto u16 = [&](int offset) { return uint16_t(memory_.read8(slot + offset) | memory_.read8(slot + offset + 1) << 8); };
  for (int n = 0; n < kHeaderBytes; n++) record.header[n] = memory_.read8(slot + n);
  record.time_stamp = memory_.read64(slot + 0);
  record.length = u16(8);
  const uint8_t type_byte = memory_.read8(slot + 10);
  record.frame_type = type_byte & 0xF;
  record.weight_shift = (type_byte >> 4) & 7;
  record.shifted = type_byte >> 7;
  record.frame_sequence = memory_.read8(slot + 11);
  const uint8_t channel_byte = memory_.read8(slot + 12);
  record.channel_field = channel_byte & 0xF;
  record.antennas = (channel_byte >> 4) & 3;
  record.channel_spare = channel_byte >> 6;
  record.status = memory_.read8(slot + 13);
  record.power[0] = u16(14);
  record.timing = u16(16);
  record.frequency = int16_t(u16(18));
  record.corrected_bytes = u16(20);
  record.failed_codewords = u16(22);
  record.payload_bytes = u16(24);
  record.power[1] = u16(26);
  record.sequence = memory_.read32(slot + kSequenceOffset);
  const size_t room = kSlotBytes - kHeaderBytes;
  const size_t count = record.payload_bytes < room ? record.payload_bytes : room;
  bench_.check(record.payload_bytes <= room, "ring %d index %u: payload bytes %u do not fit the slot", channel,
               index, record.payload_bytes);
  record.payload = memory_.read_bytes(slot + kHeaderBytes, count);
  return record;
}

void Host::observe_beat(uint32_t address, uint16_t strobe) {
  for (int channel = 0; channel < kChannels; channel++) {
    Ring &ring = rings_[channel];
    if (!ring.configured) continue;
    if (address < ring.base || uint64_t(address) >= uint64_t(ring.base) + uint64_t(ring.slots()) * kSlotBytes) {
      continue;
    }
    const uint32_t position = (address - ring.base) / kSlotBytes;
    const uint32_t offset = (address - ring.base) % kSlotBytes;
    bool host_owned = false;
    for (uint16_t index = ring.free_index; index != ring.done_seen; index++) {
      if (index % ring.slots() == position) host_owned = true;
    }
    bench_.check(!host_owned, "DMA wrote 0x%08X in ring %d slot %u, which the host owns (free %u, done %u)",
                 address, channel, position, ring.free_index, ring.done_seen);
    bench_.check(!ring.sealed[position], "DMA wrote 0x%08X in ring %d slot %u after that slot's record was complete",
                 address, channel, position);
    if (offset == 16 && (strobe & 0xF000)) ring.sealed[position] = true;
    return;
  }
  bench_.error("DMA wrote 0x%08X (strobe 0x%04X), outside every configured ring", address, strobe);
}
