// Frame sync: correlator, frame frequency, candidate queue, header decision and payload bits
#include <algorithm>
#include <cmath>

#include "lrx_model.h"

namespace lrx {

namespace {

constexpr int SYNC_DIRECTIONS = 64;
constexpr int PHASE_STEPS = 1024;

int round_away(double value) { return int(std::floor(std::fabs(value) + 0.5)) * (value >= 0 ? 1 : -1); }

struct SyncTable {
  std::array<int, SYNC_DIRECTIONS> cosine{}, sine{};
  SyncTable() {
    for (int t = 0; t < SYNC_DIRECTIONS; t++) {
      cosine[t] = round_away(128.0 * std::cos(2.0 * M_PI * t / SYNC_DIRECTIONS));
      sine[t] = round_away(128.0 * std::sin(2.0 * M_PI * t / SYNC_DIRECTIONS));
    }
  }
};

const SyncTable sync_table;

int final_sector(int bits, int k) { return (GRAY_TO_SECTOR[bits] - k) & 7; }

// Reliability of the top `count` Gray bits of a symbol, token bit k being Gray bit k + 3 - count
std::array<int, 3> bit_reliability(int sector, int margin, bool up, int count) {
  std::array<int, 3> reliability{};
  const int weak = weak_gray_bit(sector, up);
  for (int k = 0; k < count; k++) reliability[k] = k + 3 - count == weak ? margin : REL_MAX;
  return reliability;
}

int payload_bits(int length) {
  int codewords = 0;
  for (int i = 0; i < 9; i++) codewords += length > RS_K * i;
  return 8 * (length + RS_PARITY * codewords);
}

uint64_t flip(uint64_t header, int bit) { return header ^ (uint64_t(1) << (HEADER_BITS - 1 - bit)); }

}  // namespace

int fine_phase(int diff_phase) { return ((diff_phase + 32) >> 6) & (PHASE_STEPS - 1); }

int sync_direction(int phase) { return ((phase + 8) >> 4) & (SYNC_DIRECTIONS - 1); }

int sync_frequency(const std::array<int, SYNC_LEN>& phases) {
  int sum = 0;
  for (int i = 0; i < SYNC_LEN; i++) sum += ((phases[i] - 128 * SYNC_WORD[i] + 512) & (PHASE_STEPS - 1)) - 512;
  return int(wrap_signed(4 * sum, 16));
}

uint16_t header_syndrome(uint64_t header) {
  const uint8_t fields[3] = {uint8_t(header >> 32), uint8_t(header >> 24), uint8_t(header >> 16)};
  return uint16_t(crc16(fields, 3) ^ (header & 0xFFFF));
}

HeaderDecision decide_header(const std::array<int, HEADER_SYMBOLS>& phases, int f_frame, bool strong) {
  HeaderDecision result;
  result.strong = strong;
  uint64_t bits = 0;
  for (int j = 0; j < HEADER_SYMBOLS; j++) {
    const int c = (64 * phases[j] - f_frame) & 0xFFFF;
    const int sector = ((c + 4096) & 0xFFFF) >> 13;
    const int o = (c + 4096) & 8191;
    const bool up = o >= 4096;
    result.distance[j] = up ? 8192 - o : o;
    result.up[j] = up;
    result.sector[j] = sector;
    const int gray = SECTOR_TO_GRAY[sector];
    const int changed = gray ^ SECTOR_TO_GRAY[(sector + (up ? 1 : 7)) & 7];
    // Gray bit 2 is b0, the first of the symbol's three header bits
    const int m = changed == 4 ? 0 : changed == 2 ? 1 : 2;
    result.flip_bit[j] = 3 * j + m;
    if (result.flip_bit[j] < HEADER_BITS) result.eligible |= 1 << j;
    bits = (bits << 3) | uint64_t(gray);
  }
  result.decided = bits >> 2;
  result.payload = int(bits & 3);
  result.syndrome = header_syndrome(result.decided);

  // the four weakest eligible symbols, ties to the newer one
  std::array<int, HEADER_SYMBOLS> order{};
  int eligible_count = 0;
  for (int j = HEADER_SYMBOLS - 1; j >= 0; j--)
    if ((result.eligible >> j) & 1) order[eligible_count++] = j;
  std::stable_sort(order.begin(), order.begin() + eligible_count,
                   [&](int a, int b) { return result.distance[a] < result.distance[b]; });
  std::copy(order.begin(), order.begin() + WEAKEST, result.weakest.begin());

  if (result.syndrome == 0) {
    result.passing = 1;
    result.crc_pass = true;
    result.header = result.decided;
  } else {
    auto eligible = [&](int j) { return (result.eligible >> j) & 1; };
    for (int i = 0; i < HEADER_SYMBOLS; i++) {
      if (!eligible(i)) continue;
      const uint16_t single = result.syndrome ^ HEADER_COLUMN[result.flip_bit[i]];
      if (single == 0) {
        result.passing++;
        result.header = flip(result.decided, result.flip_bit[i]);
        result.flips = 1;
      }
      for (int j = i + 1; j < HEADER_SYMBOLS; j++) {
        if (!eligible(j) || (single ^ HEADER_COLUMN[result.flip_bit[j]]) != 0) continue;
        result.passing++;
        result.header = flip(flip(result.decided, result.flip_bit[i]), result.flip_bit[j]);
        result.flips = 2;
      }
    }
    for (int left_out = 0; left_out < WEAKEST; left_out++) {
      uint16_t syndrome = result.syndrome;
      uint64_t header = result.decided;
      for (int k = 0; k < WEAKEST; k++) {
        if (k == left_out) continue;
        syndrome ^= HEADER_COLUMN[result.flip_bit[result.weakest[k]]];
        header = flip(header, result.flip_bit[result.weakest[k]]);
      }
      if (syndrome != 0) continue;
      result.passing++;
      result.header = header;
      result.flips = 3;
    }
    // patterns are still counted for a weak candidate, but only the decided header may pass
    result.crc_pass = strong && result.passing == 1;
  }
  if (!result.crc_pass) {
    result.header = result.decided;
    result.flips = 0;
  } else {
    const int length = int(result.header >> 28) & 0xFFF;
    result.good = length >= 1 && length <= MAX_FRAME_BYTES;
  }
  return result;
}

int sector_error(int angle, int frequency) { return ((angle - frequency + 4096) & 0xFFFF) >> 13; }

int sync_cos(int index) { return sync_table.cosine[index]; }
int sync_sin(int index) { return sync_table.sine[index]; }

void FrameSync::reset() {
  for (auto& st : state_) st = State{};
  ring_.fill(0);
  last_ring_period_ = -1;
}

void FrameSync::station_time(int period, uint64_t time) {
  if (period == last_ring_period_) return;
  ring_[period & 255] = time;
  last_ring_period_ = period;
}

void FrameSync::disable_channel(int channel, std::vector<FrameToken>& out, FrameSyncEvents& events) {
  State& st = state_[channel];
  if (st.mode == Mode::Open) {
    FrameToken token;
    token.kind = FrameKind::Abort;
    token.channel = channel;
    out.push_back(token);
    events.aborted = true;
  }
  st = State{};
}

void FrameSync::push(const Decision& decision, std::vector<FrameToken>& out, FrameSyncEvents& events,
                     bool referenced) {
  const int channel = decision.channel;
  State& st = state_[channel];
  last_checked = false;
  st.referenced = referenced ? std::min(st.referenced + 1, SYNC_LEN) : 0;

  // correlator on the fine phases
  const int p = fine_phase(decision.diff_phase);
  if (decision.burst_start) {
    st.fill = 0;
    st.counter = 0;
  } else {
    st.fill = std::min(st.fill + 1, SYNC_LEN);
    st.counter++;
  }
  std::array<int, SYNC_LEN> window{};
  for (int i = 0; i < SYNC_LEN - 1; i++) window[i] = st.phase[i];
  window[SYNC_LEN - 1] = p;
  int cx = 0, cy = 0;
  for (int i = 0; i < SYNC_LEN; i++) {
    const int t = (sync_direction(window[i]) - 8 * SYNC_WORD[i]) & (SYNC_DIRECTIONS - 1);
    cx += sync_table.cosine[t];
    cy += sync_table.sine[t];
  }
  last_cx = cx;
  last_cy = cy;
  const int64_t magnitude = int64_t(cx) * cx + int64_t(cy) * cy;
  last_magnitude = magnitude;
  const bool candidate = st.fill == SYNC_LEN && magnitude >= 16 * int64_t(sync_threshold) * sync_threshold;
  last_f_frame = sync_frequency(window);

  // a burst start closes an open frame, clears the queue in every mode and starts a search
  bool counted = !decision.burst_start;
  if (decision.burst_start) {
    if (st.mode == Mode::Open) {
      FrameToken token;
      token.kind = FrameKind::Abort;
      token.channel = channel;
      out.push_back(token);
      events.aborted = true;
    }
    st.mode = Mode::Search;
    st.search = 0;
    st.search_from_start = true;
    st.queue.clear();
  } else if (st.mode == Mode::Open) {
    const int count = std::min(3, st.remaining);
    FrameToken token;
    token.kind = FrameKind::Bits;
    token.channel = channel;
    token.bit_count = count;
    const int sector = final_sector(decision.bits, sector_error(st.f_frame, decision.frequency));
    token.bits = SECTOR_TO_GRAY[sector] >> (3 - count);
    token.reliability = bit_reliability(sector, decision.margin, decision.margin_up, count);
    st.remaining -= count;
    token.last = st.remaining == 0;
    out.push_back(token);
    if (token.last) {
      events.release = true;
      st.mode = Mode::Search;
      st.search = 0;
      st.search_from_start = false;
      counted = false;
    }
  } else if (st.mode == Mode::Search) {
    st.search = std::min(st.search + 1, 255);
  }

  if (st.mode == Mode::Search && counted) {
    // header check of the head candidate on the 13 newest phases and this decision's
    if (!st.queue.empty() && st.queue.front().check == (st.counter & 15)) {
      const Candidate head = st.queue.front();
      st.queue.pop_front();
      std::array<int, HEADER_SYMBOLS> phases{};
      for (int j = 0; j < HEADER_SYMBOLS; j++) phases[j] = window[SYNC_LEN - HEADER_SYMBOLS + j];
      const HeaderDecision header = decide_header(phases, head.f_frame, head.strong);
      last_checked = true;
      last_header = header;
      if (!header.good) {
        events.crc_failure = true;
      } else {
        const int length = int(header.header >> 28) & 0xFFF;
        st.queue.clear();
        events.lock = true;
        st.mode = Mode::Open;
        st.f_frame = head.f_frame;
        FrameToken open;
        open.kind = FrameKind::Open;
        open.channel = channel;
        // a victim's samples reach the matched filter CANCEL_DELAY periods late
        const int delay = ((delayed >> channel) & 1) ? CANCEL_DELAY : 0;
        open.header.time_stamp = ring_[(head.period - delay) & 255];
        open.header.reference = head.reference;
        open.header.length = length;
        open.header.frame_type = int(header.header >> 24) & 0xF;
        open.header.frame_sequence = int(header.header >> 16) & 0xFF;
        open.header.timing = head.timing;
        open.header.frequency = head.f_frame;
        open.header.power = head.power;
        open.header.weights = head.weights;
        out.push_back(open);
        FrameToken bits;
        bits.kind = FrameKind::Bits;
        bits.channel = channel;
        bits.bit_count = 2;
        bits.bits = header.payload;
        const int lock = HEADER_SYMBOLS - 1;
        bits.reliability = bit_reliability(header.sector[lock], std::min(REL_MAX, header.distance[lock] >> MARGIN_STEP_LOG2),
                                           header.up[lock], 3);
        bits.reliability[2] = 0;
        st.remaining = payload_bits(length) - 2;
        out.push_back(bits);
      }
    }
    if (st.mode == Mode::Search && candidate && st.search <= search_length) {
      if (st.queue.size() == CANDIDATE_QUEUE) {
        events.candidate_overflow = true;
      } else {
        Candidate entry;
        entry.check = (st.counter + HEADER_SYMBOLS) & 15;
        entry.f_frame = last_f_frame;
        entry.strong = magnitude >= STRONG_MAGNITUDE;
        entry.period = decision.period;
        entry.timing = decision.timing;
        entry.power = decision.power;
        entry.weights = decision.weights;
        entry.reference = st.referenced == SYNC_LEN;
        st.queue.push_back(entry);
      }
    }
  }

  if (st.mode == Mode::Search && st.search >= search_length && st.queue.empty()) {
    st.mode = Mode::Idle;
    if (st.search_from_start) events.release = true;
  }

  // queue head checked on one of the next two decisions
  const int due_in = st.queue.empty() ? 0 : (st.queue.front().check - st.counter) & 15;
  st.header_due = st.mode == Mode::Search && (due_in == 1 || due_in == 2);

  std::rotate(st.phase.begin(), st.phase.begin() + 1, st.phase.end());
  st.phase[SYNC_LEN - 2] = uint16_t(p);
}

}  // namespace lrx
