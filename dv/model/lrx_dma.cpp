// DMA at transaction level: slot allocation, record assembly and sequence numbers
#include "lrx_model.h"

namespace lrx {

namespace {

void put(std::vector<uint8_t>& bytes, int offset, uint64_t value, int size) {
  for (int k = 0; k < size; k++) bytes[offset + k] = uint8_t(value >> (8 * k));
}

uint64_t get(const std::vector<uint8_t>& bytes, int offset, int size) {
  uint64_t value = 0;
  for (int k = size - 1; k >= 0; k--) value = (value << 8) | bytes[offset + k];
  return value;
}

}  // namespace

RecordHeader parse_record_header(const std::vector<uint8_t>& bytes) {
  RecordHeader h;
  h.time_stamp = get(bytes, 0, 8);
  h.length = int(get(bytes, 8, 2));
  const int type_byte = int(get(bytes, 10, 1));
  h.frame_type = type_byte & 0xF;
  h.weights.shift = (type_byte >> 4) & 7;
  h.weights.shifted = type_byte >> 7;
  h.frame_sequence = int(get(bytes, 11, 1));
  const int channel_byte = int(get(bytes, 12, 1));
  h.channel = channel_byte & 0xF;
  h.weights.mask = (channel_byte >> 4) & 3;
  h.status = int(get(bytes, 13, 1));
  h.power[ANTENNA_A] = int(get(bytes, 14, 2));
  h.timing = int(get(bytes, 16, 2));
  h.frequency = int(int16_t(get(bytes, 18, 2)));
  h.corrected_bytes = int(get(bytes, 20, 2));
  h.failed_codewords = int(get(bytes, 22, 2));
  h.payload_bytes = int(get(bytes, 24, 2));
  h.power[ANTENNA_B] = int(get(bytes, 26, 2));
  h.sequence = uint32_t(get(bytes, 28, 4));
  return h;
}

void Dma::reset() {
  for (auto& st : state_) st = State{};
}

Record Dma::complete(int channel, State& st, int status, int corrected, int failed, bool errata, bool conflict) {
  std::vector<uint8_t>& slot = st.slot;
  put(slot, 0, st.header.time_stamp, 8);
  put(slot, 8, st.header.length & 0xFFF, 2);
  const Weights& weights = st.header.weights;
  put(slot, 10, (st.header.frame_type & 0xF) | ((weights.shift & 7) << 4) | ((weights.shifted & 1) << 7), 1);
  put(slot, 11, st.header.frame_sequence & 0xFF, 1);
  put(slot, 12, (channel & 0xF) | ((weights.mask & 3) << 4), 1);
  const int flags = (failed ? 8 : 0) | (errata ? 16 : 0) | (conflict ? 32 : 0) | (st.header.reference ? 64 : 0);
  put(slot, 13, (status & 3) | flags, 1);
  put(slot, 14, st.header.power[ANTENNA_A] & 0xFFFF, 2);
  put(slot, 16, st.header.timing & 0xFFFF, 2);
  put(slot, 18, st.header.frequency & 0xFFFF, 2);
  put(slot, 20, corrected & 0xFFFF, 2);
  put(slot, 22, failed & 0xFFFF, 2);
  put(slot, 24, st.payload_bytes, 2);
  put(slot, 26, st.header.power[ANTENNA_B] & 0xFFFF, 2);
  put(slot, 28, st.sequence, 4);

  Record record;
  record.channel = channel;
  record.ring_index = st.ring_index;
  record.bytes.assign(slot.begin(), slot.begin() + RECORD_HEADER_BYTES + st.payload_bytes);
  st.open = false;
  st.done = (st.done + 1) & 0xFFFF;
  if (config.auto_free) st.free = st.done;
  return record;
}

bool Dma::push(const RecordToken& token, Record& record, bool& ring_full_drop) {
  State& st = state_[token.channel];
  ring_full_drop = false;
  switch (token.kind) {
    case RecordKind::Open: {
      const int slots = 1 << std::min(config.ring_log2_slots[token.channel], 8);
      if (!config.enable || ((st.alloc - st.free) & 0xFFFF) >= slots) {
        st.dropping = true;
        ring_full_drop = true;
        return false;
      }
      st.dropping = false;
      st.open = true;
      st.ring_index = st.alloc;
      st.alloc = (st.alloc + 1) & 0xFFFF;
      st.sequence = st.sequence == 0xFFFFFFFFu ? 1 : st.sequence + 1;
      st.header = token.header;
      st.slot.assign(SLOT_BYTES, 0);
      st.payload_bytes = 0;
      return false;
    }
    case RecordKind::Data:
      if (!st.open) return false;
      for (int lane = 0; lane < 16; lane++) {
        if (!((token.strobe >> lane) & 1)) continue;
        st.slot[token.offset + lane] = token.data[lane];
        st.payload_bytes++;
      }
      return false;
    default:
      if (st.dropping) {
        st.dropping = false;
        return false;
      }
      if (!st.open) return false;
      record = complete(token.channel, st, token.status, token.corrected_bytes, token.failed_codewords,
                        token.errata_corrected, token.conflict);
      return true;
  }
}

void Dma::disable(std::vector<Record>& records) {
  config.enable = false;
  for (int c = 0; c < NUM_CHANNELS; c++) {
    State& st = state_[c];
    if (st.open) {
      records.push_back(complete(c, st, STATUS_ABORTED, 0, 0));
      // the rest of the record's tokens are discarded up to its close
      st.dropping = true;
    }
  }
}

}  // namespace lrx
