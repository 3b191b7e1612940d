// Frame sync: correlator, candidate queue, header check, sector correction and payload bits
#include <algorithm>
#include <cmath>

#include "lrx_model.h"

namespace lrx {

namespace {

constexpr int SYNC_DIRECTIONS = 64;
constexpr int HEADER_SYMBOLS = 14;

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

int correct_bits(int bits, int k) { return SECTOR_TO_GRAY[(GRAY_TO_SECTOR[bits] - k) & 7]; }

struct HeaderRead {
  bool good = false;
  uint64_t bits = 0;
  int newest = 0;  // corrected Gray bits of the newest symbol
};

// 14 corrected symbols read as the 40 header bits and checked
HeaderRead read_header(const std::array<int, 14>& symbols, int k) {
  HeaderRead read;
  for (int s = 0; s < 13; s++) read.bits = (read.bits << 3) | correct_bits(symbols[s], k);
  read.newest = correct_bits(symbols[13], k);
  read.bits = (read.bits << 1) | (read.newest >> 2);
  const int length = int(read.bits >> 28) & 0xFFF;
  const uint8_t fields[3] = {uint8_t(read.bits >> 32), uint8_t(read.bits >> 24), uint8_t(read.bits >> 16)};
  read.good = crc16(fields, 3) == (read.bits & 0xFFFF) && length >= 1 && length <= MAX_FRAME_BYTES;
  return read;
}

int second_choice(int bits, bool up) { return SECTOR_TO_GRAY[(GRAY_TO_SECTOR[bits] + (up ? 1 : 7)) & 7]; }

int payload_bits(int length) {
  int codewords = 0;
  for (int i = 0; i < 9; i++) codewords += length > RS_K * i;
  return 8 * (length + RS_PARITY * codewords);
}

}  // namespace

std::array<int, RETRY_PICKS> retry_picks(const std::array<int, 14>& reliability) {
  std::array<int, 14> order{};
  for (int position = 0; position < HEADER_SYMBOLS; position++) order[position] = position;
  std::sort(order.begin(), order.end(), [&](int a, int b) {
    return reliability[a] != reliability[b] ? reliability[a] < reliability[b] : a < b;
  });
  std::array<int, RETRY_PICKS> picks{};
  std::copy(order.begin(), order.begin() + RETRY_PICKS, picks.begin());
  return picks;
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

void FrameSync::push(const Decision& decision, std::vector<FrameToken>& out, FrameSyncEvents& events) {
  const int channel = decision.channel;
  State& st = state_[channel];

  // correlator and the decision's reliability
  const int u = ((decision.diff_phase + 512) >> 10) & (SYNC_DIRECTIONS - 1);
  const int offset = (decision.diff_phase - decision.frequency + 4096) & 8191;
  const bool upper = offset >= 4096;
  const int reliability = std::min((upper ? 8192 - offset : offset) >> 4, 255);
  if (decision.burst_start) {
    st.fill = 0;
    st.counter = 0;
  } else {
    st.fill = std::min(st.fill + 1, SYNC_LEN);
    st.counter++;
  }
  int cx = 0, cy = 0;
  for (int i = 0; i < SYNC_LEN; i++) {
    const int phase = i < SYNC_LEN - 1 ? st.phase[i] : u;
    const int t = (phase - 8 * SYNC_WORD[i]) & (SYNC_DIRECTIONS - 1);
    cx += sync_table.cosine[t];
    cy += sync_table.sine[t];
  }
  std::rotate(st.phase.begin(), st.phase.begin() + 1, st.phase.end());
  st.phase[SYNC_LEN - 2] = uint8_t(u);
  last_cx = cx;
  last_cy = cy;
  const int64_t magnitude = int64_t(cx) * cx + int64_t(cy) * cy;
  const bool candidate = st.fill == SYNC_LEN && magnitude >= 16 * int64_t(sync_threshold) * sync_threshold;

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
    token.bits = correct_bits(decision.bits, sector_error(st.frame_frequency, decision.frequency)) >> (3 - count);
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
    // header check of the head candidate
    if (!st.queue.empty() && st.queue.front().check == (st.counter & 15)) {
      const Candidate head = st.queue.front();
      st.queue.pop_front();
      // the header as decided, then the 15 retries over the four least reliable symbols
      std::array<int, 14> symbols{}, rel{};
      std::array<bool, 14> up{};
      for (int s = 0; s < 13; s++) {
        symbols[s] = st.history[s];
        rel[s] = st.reliability[s];
        up[s] = st.up[s];
      }
      symbols[13] = decision.bits;
      rel[13] = reliability;
      up[13] = upper;
      HeaderRead chosen = read_header(symbols, head.k);
      if (!chosen.good) {
        std::array<int, 14> by_position{};
        for (int position = 0; position < HEADER_SYMBOLS; position++) by_position[position] = rel[13 - position];
        const std::array<int, RETRY_PICKS> picks = retry_picks(by_position);
        bool agree = true;
        HeaderRead first;
        for (int v = 1; v < 1 << RETRY_PICKS; v++) {
          std::array<int, 14> variant = symbols;
          for (int j = 0; j < RETRY_PICKS; j++) {
            const int s = 13 - picks[j];
            if ((v >> j) & 1) variant[s] = second_choice(symbols[s], up[s]);
          }
          const HeaderRead retry = read_header(variant, head.k);
          if (!retry.good) continue;
          if (!first.good) first = retry;
          agree = agree && retry.bits == first.bits;
        }
        if (first.good && agree) chosen = first;
      }
      const bool good = chosen.good;
      const uint64_t header = chosen.bits;
      const int newest = chosen.newest;
      const int length = int(header >> 28) & 0xFFF;
      const int frame_type = int(header >> 24) & 0xF;
      const int frame_sequence = int(header >> 16) & 0xFF;
      if (!good) {
        events.crc_failure = true;
      } else {
        st.queue.clear();
        events.lock = true;
        st.mode = Mode::Open;
        st.frame_frequency = head.frequency;
        FrameToken open;
        open.kind = FrameKind::Open;
        open.channel = channel;
        open.header.time_stamp = ring_[head.period & 255];
        open.header.length = length;
        open.header.frame_type = frame_type;
        open.header.frame_sequence = frame_sequence;
        open.header.timing = head.timing;
        open.header.frequency = head.frequency;
        open.header.power = head.power;
        out.push_back(open);
        FrameToken bits;
        bits.kind = FrameKind::Bits;
        bits.channel = channel;
        bits.bit_count = 2;
        bits.bits = newest & 3;
        st.remaining = payload_bits(length) - 2;
        out.push_back(bits);
      }
    }
    if (st.mode == Mode::Search && candidate && st.search <= search_length) {
      if (st.queue.size() == CANDIDATE_QUEUE) {
        events.candidate_overflow = true;
      } else {
        const int angle = cordic_angle(32 * cx, 32 * cy);
        const int k = sector_error(angle, decision.frequency);
        Candidate entry;
        entry.check = (st.counter + HEADER_SYMBOLS) & 15;
        entry.k = k;
        entry.frequency = int(wrap_signed(decision.frequency + 8192 * k, 16));
        entry.period = decision.period;
        entry.timing = decision.timing;
        entry.power = decision.power;
        st.queue.push_back(entry);
      }
    }
  }

  if (st.mode == Mode::Search && st.search >= search_length && st.queue.empty()) {
    st.mode = Mode::Idle;
    if (st.search_from_start) events.release = true;
  }

  std::rotate(st.history.begin(), st.history.begin() + 1, st.history.end());
  st.history[HEADER_SYMBOLS - 2] = uint8_t(decision.bits);
  std::rotate(st.reliability.begin(), st.reliability.begin() + 1, st.reliability.end());
  st.reliability[HEADER_SYMBOLS - 2] = uint8_t(reliability);
  std::rotate(st.up.begin(), st.up.begin() + 1, st.up.end());
  st.up[HEADER_SYMBOLS - 2] = upper;
}

}  // namespace lrx
