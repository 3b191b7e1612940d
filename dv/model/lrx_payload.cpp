// Payload unit and RS decoder at transaction level: descramble, pack, syndromes, decode, drain
#include <algorithm>

#include "lrx_model.h"

namespace lrx {

ErasureConfig ErasureConfig::from_register(uint32_t value) {
  ErasureConfig config;
  config.enable = value & 1;
  config.threshold = int((value >> 4) & 0xF);
  config.max = std::clamp(int((value >> 8) & 7), 1, ERASURE_MAX);
  return config;
}

uint32_t ErasureConfig::to_register() const {
  return uint32_t(enable) | uint32_t(threshold & 0xF) << 4 | uint32_t(max & 7) << 8;
}

void insert_candidate(std::vector<ErasureCandidate>& list, const ErasureCandidate& byte, int threshold, int max) {
  if (byte.reliability >= threshold) return;
  auto place = list.begin();
  while (place != list.end() && place->reliability <= byte.reliability) ++place;
  list.insert(place, byte);
  if (int(list.size()) > max) list.pop_back();
}

void Payload::reset() {
  for (auto& st : state_) st = State{};
  jobs.clear();
  results.clear();
}

void Payload::finish_codeword(State& st, int channel, std::vector<RecordToken>& out, PayloadEvents& events) {
  const bool final_codeword = st.remaining == 0;
  RsJob job;
  job.channel = channel;
  job.half = st.half;
  job.final_codeword = final_codeword;
  job.length = st.data_bytes + RS_PARITY;
  job.syndrome = st.syndrome;
  job.erasure_enable = st.erasure.enable;
  job.erasure_count = int(st.candidates.size());
  for (size_t k = 0; k < st.candidates.size(); k++) job.erasure_position[k] = uint8_t(st.candidates[k].index);
  st.candidates.clear();
  const RsResult result = rs_decode(job);
  if (keep_jobs) {
    jobs.push_back(job);
    results.push_back(result);
  }
  st.half ^= 1;

  // drain with the corrections applied
  std::array<uint8_t, RS_K> data = st.buffer;
  if (result.failed) {
    st.failed |= 1 << st.codeword;
    events.failed_codewords++;
    if (result.conflict) {
      st.conflict = true;
      events.conflict_codewords++;
    }
  } else {
    // an erased byte that was right has a zero value and is not counted
    for (int c = 0; c < result.count; c++) {
      st.corrected += result.value[c] != 0;
      if (result.position[c] < st.data_bytes) data[result.position[c]] ^= result.value[c];
    }
    if (result.errata) {
      st.errata = true;
      events.errata_codewords++;
    }
  }
  const int base = RECORD_HEADER_BYTES + RS_K * st.codeword;
  const int skew = base % 16;
  const int beats = (skew + st.data_bytes + 15) / 16;
  for (int j = 0; j < beats; j++) {
    RecordToken beat;
    beat.kind = RecordKind::Data;
    beat.channel = channel;
    beat.offset = base - skew + 16 * j;
    beat.burst_first = j == 0;
    beat.burst_last = j == beats - 1;
    beat.final_codeword = final_codeword;
    for (int lane = 0; lane < 16; lane++) {
      const int index = 16 * j + lane - skew;
      if (index < 0 || index >= st.data_bytes) continue;
      beat.strobe |= uint16_t(1u << lane);
      beat.data[lane] = data[index];
    }
    out.push_back(beat);
  }

  if (final_codeword) {
    RecordToken close;
    close.kind = RecordKind::Close;
    close.channel = channel;
    close.status = STATUS_OK;
    close.corrected_bytes = st.corrected;
    close.failed_codewords = st.failed;
    close.errata_corrected = st.errata;
    close.conflict = st.conflict;
    out.push_back(close);
    st.active = false;
    return;
  }
  st.codeword++;
  st.data_bytes = std::min(RS_K, st.remaining);
  st.remaining -= st.data_bytes;
  st.byte_index = 0;
  st.syndrome.fill(0);
}

void Payload::push(const FrameToken& token, std::vector<RecordToken>& out, PayloadEvents& events) {
  State& st = state_[token.channel];
  if (token.kind == FrameKind::Open) {
    st.active = true;
    st.header = token.header;
    st.scrambler = scrambler_seed(token.header.frame_type, token.header.frame_sequence);
    st.partial = st.partial_bits = 0;
    st.byte_index = 0;
    st.codeword = 0;
    st.data_bytes = std::min(RS_K, token.header.length);
    st.remaining = token.header.length - st.data_bytes;
    st.syndrome.fill(0);
    st.corrected = 0;
    st.failed = 0;
    st.errata = false;
    st.conflict = false;
    st.erasure = erasure;
    st.byte_reliability = REL_MAX;
    st.candidates.clear();
    RecordToken open;
    open.kind = RecordKind::Open;
    open.channel = token.channel;
    open.header = token.header;
    out.push_back(open);
    return;
  }

  if (token.kind == FrameKind::Abort) {
    // every codeword completed before the abort has been drained
    st.candidates.clear();
    if (!st.active) return;
    RecordToken close;
    close.kind = RecordKind::Close;
    close.channel = token.channel;
    close.status = STATUS_ABORTED;
    close.corrected_bytes = st.corrected;
    close.failed_codewords = st.failed;
    close.errata_corrected = st.errata;
    close.conflict = st.conflict;
    out.push_back(close);
    st.active = false;
    return;
  }

  if (!st.active) return;
  for (int b = token.bit_count - 1; b >= 0 && st.active; b--) {
    const int feedback = ((st.scrambler >> 14) ^ (st.scrambler >> 13)) & 1;
    const int bit = ((token.bits >> b) & 1) ^ feedback;
    st.scrambler = ((st.scrambler << 1) | feedback) & 0x7FFF;
    st.partial = ((st.partial << 1) | bit) & 0xFF;
    st.byte_reliability = std::min(st.byte_reliability, token.reliability[b]);
    if (++st.partial_bits < 8) continue;
    st.partial_bits = 0;
    const uint8_t byte = uint8_t(st.partial);
    if (st.erasure.enable)
      insert_candidate(st.candidates, {st.byte_index, st.byte_reliability}, st.erasure.threshold, st.erasure.max);
    st.byte_reliability = REL_MAX;
    for (int j = 0; j < RS_PARITY; j++) st.syndrome[j] = gf::mul(st.syndrome[j], gf::pow_alpha(j)) ^ byte;
    if (st.byte_index < st.data_bytes) st.buffer[st.byte_index] = byte;
    if (++st.byte_index == st.data_bytes + RS_PARITY) finish_codeword(st, token.channel, out, events);
  }

  // a last token before the frame's last byte closes the record as aborted
  if (token.last && st.active) {
    RecordToken close;
    close.kind = RecordKind::Close;
    close.channel = token.channel;
    close.status = STATUS_ABORTED;
    close.corrected_bytes = st.corrected;
    close.failed_codewords = st.failed;
    close.errata_corrected = st.errata;
    close.conflict = st.conflict;
    out.push_back(close);
    st.active = false;
  }
}

}  // namespace lrx
