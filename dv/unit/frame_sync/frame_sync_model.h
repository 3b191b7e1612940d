// Reference model of the frame sync, written from the Frame sync section of the design specification
#pragma once

#include <cmath>
#include <algorithm>
#include <cstdio>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "lrx_cordic_model.h"

namespace lrx_model {

constexpr int kSyncWord[16] = {2, 6, 3, 6, 5, 1, 0, 7, 3, 4, 0, 2, 2, 2, 0, 1};
constexpr int kSectorToGray[8] = {0, 1, 3, 2, 6, 7, 5, 4};
constexpr int kGrayToSector[8] = {0, 1, 3, 2, 7, 6, 4, 5};
// Interference canceller: a victim's delay in periods, and the reference flag's lag behind a decision
constexpr int kCancelDelay = 48;
constexpr int kReferenceLag = 16;

enum TokenKind { kOpen = 0, kBits = 1, kAbort = 2 };
enum EventKind { kCrcFailure = 0, kOverflow = 1, kLock = 2, kAborted = 3, kRelease = 4 };

struct FsDecision {
  int channel = 0;
  bool burst_start = false;
  int period = 0;
  int bits = 0;
  // Margin to the nearer sector edge (0 to 15) and whether that edge is towards the next sector
  int margin = 15;
  bool margin_up = false;
  int diff_phase = 0;
  int frequency = 0;
  int timing = 0;
  int power = 0;
  int power_b = 0;
  // weights_t as packed: mask << 4 | shifted << 3 | shift
  int weights = 0x10;
};

struct Token {
  int kind = 0;
  int channel = 0;
  int bit_count = 0;
  int bits = 0;
  // reliability[k] of bits[k] in bits 4k to 4k + 3
  int reliability = 0;
  bool last = false;
  uint64_t time_stamp = 0;
  int length = 0;
  int frame_type = 0;
  int frame_sequence = 0;
  int timing = 0;
  int frequency = 0;
  int power = 0;
  int power_b = 0;
  int weights = 0;
  bool reference = false;

  bool operator==(const Token &o) const {
    return kind == o.kind && channel == o.channel && bit_count == o.bit_count && bits == o.bits &&
           reliability == o.reliability && last == o.last && time_stamp == o.time_stamp && length == o.length &&
           frame_type == o.frame_type && frame_sequence == o.frame_sequence &&
           timing == o.timing && frequency == o.frequency && power == o.power &&
           power_b == o.power_b && weights == o.weights && reference == o.reference;
  }
};

inline int remap_bits(int bits, int sectors) {
  return kSectorToGray[(kGrayToSector[bits] - sectors + 8) & 7];
}

// The detector's margin and side for its corrected angle c = diff_phase - frequency
// (Design specification, section Erasure decoding, Symbol reliability)
inline void detector_margin(FsDecision &d) {
  const int o = (d.diff_phase - d.frequency + 4096) & 0x1FFF;
  d.margin_up = o >= 4096;
  const int e = d.margin_up ? 8192 - o : o;
  d.margin = std::min(15, e >> 8);
}

// Gray bits that change across the nearer edge of final sector s, a mask with b0 as its bit 2
inline int weak_mask(int sector, bool up) {
  return kSectorToGray[sector & 7] ^ kSectorToGray[(sector + (up ? 1 : 7)) & 7];
}

// Packed reliabilities of a three-bit symbol: the margin for its weak bit, 15 for the others
inline int symbol_reliability(int weak, int margin) {
  int packed = 0;
  for (int k = 0; k < 3; k++) packed |= ((weak >> k & 1) ? margin : 15) << (4 * k);
  return packed;
}

inline int reliability_of(const Token &t, int k) { return (t.reliability >> (4 * k)) & 15; }

inline int round_half_away(double value) {
  return value >= 0 ? int(std::floor(value + 0.5)) : -int(std::floor(-value + 0.5));
}

inline uint16_t crc16_bits(const int *bits, int count, uint16_t preset = 0xFFFF) {
  uint16_t crc = preset;
  for (int index = 0; index < count; index++) {
    const bool feedback = ((crc >> 15) & 1) ^ bits[index];
    crc = uint16_t(crc << 1);
    if (feedback) crc ^= 0x1021;
  }
  return crc;
}

class FrameSyncModel {
 public:
  static constexpr int kChannels = 16;
  static constexpr int kHeaderSymbols = 14;
  static constexpr int kWeakest = 4;
  // m of a strong candidate, |C| of at least 12 of 16 terms
  static constexpr int64_t kStrongMagnitude = 16 * 384 * 384;

  FrameSyncModel() {
    for (int t = 0; t < 64; t++) {
      cos_[t] = round_half_away(128.0 * std::cos(2.0 * M_PI * t / 64.0));
      sin_[t] = round_half_away(128.0 * std::sin(2.0 * M_PI * t / 64.0));
    }
    // Syndrome change of each header bit, from the CRC with a zero preset
    for (int b = 0; b < 40; b++) {
      int word[40] = {};
      word[b] = 1;
      columns_[b] = uint16_t(crc16_bits(word, 24, 0) ^ received_crc(word));
    }
    reset();
  }

  int threshold = 320;
  int search_length = 60;
  // The canceller's victims, whose time stamps are read the delay earlier, and its flag of a
  // channel's output sample of a period; none is referenced without one
  uint16_t victims = 0;
  std::function<bool(int channel, int period)> reference_flag;

  // Outputs of the last call
  std::vector<Token> tokens;
  std::vector<int> events;
  bool last_candidate = false;
  int last_magnitude = 0;
  bool last_strong = false;
  int last_f_frame = 0;

  // The header check of the last call, if one was due
  struct HeaderCheck {
    int bits[42] = {};
    int flip[kHeaderSymbols] = {};
    bool eligible[kHeaderSymbols] = {};
    int distance[kHeaderSymbols] = {};
    int weakest[kWeakest] = {};
    uint16_t syndrome = 0;
    int passing = 0;
    int flipped[3] = {-1, -1, -1};
    bool strong = false;
    bool crc_pass = false;
    int length = 0;
    bool pass = false;
  };
  bool last_checked = false;
  HeaderCheck last_check;

  // Station-time ring: written as the design writes it
  uint64_t ring[256] = {};
  bool ring_written = false;
  int ring_last_period = 0;

  void reset() {
    for (int c = 0; c < kChannels; c++) clear_channel(c);
    ring_written = false;
  }

  void mf_sample(int period, uint64_t time) {
    if (!ring_written || period != ring_last_period) {
      ring[period] = time;
      ring_last_period = period;
      ring_written = true;
    }
  }

  bool frame_open(int channel) const { return channels_[channel].mode == kModeOpen; }
  bool frame_active(int channel) const { return channels_[channel].mode != kModeIdle; }
  int queued(int channel) const { return int(channels_[channel].queue.size()); }
  int fill(int channel) const { return channels_[channel].fill; }
  uint16_t column(int bit) const { return columns_[bit]; }

  // Channel disable: state to reset values, an open frame is aborted
  void disable(int channel) {
    tokens.clear();
    events.clear();
    if (channels_[channel].mode == kModeOpen) {
      Token token;
      token.kind = kAbort;
      token.channel = channel;
      tokens.push_back(token);
      events.push_back(kAborted);
    }
    clear_channel(channel);
  }

  // Locks through second choices, and refusals by kind
  int retries_taken = 0;
  int pairs_taken = 0;
  int triples_taken = 0;
  int refused_ambiguous = 0;
  int refused_length = 0;
  int refused_weak = 0;
  int ineligible_checks = 0;
  bool debug = false;

  // Header decision of 14 phases, oldest first, against f_frame
  HeaderCheck check_header(const int *phases, int f_frame, bool strong) const {
    HeaderCheck h;
    h.strong = strong;
    for (int j = 0; j < kHeaderSymbols; j++) {
      const int c = (64 * phases[j] - f_frame) & 0xFFFF;
      const int sector = ((c + 4096) & 0xFFFF) >> 13;
      const int o = (c + 4096) & 0x1FFF;
      const bool up = o >= 4096;
      h.distance[j] = up ? 8192 - o : o;
      const int gray = kSectorToGray[sector];
      const int changed = gray ^ kSectorToGray[(sector + (up ? 1 : 7)) & 7];
      for (int b = 0; b < 3; b++) {
        h.bits[3 * j + b] = (gray >> (2 - b)) & 1;
        if ((changed >> (2 - b)) & 1) h.flip[j] = 3 * j + b;
      }
      h.eligible[j] = h.flip[j] < 40;
    }
    // Four weakest eligible symbols by (distance, 13 - j)
    bool taken[kHeaderSymbols] = {};
    for (int w = 0; w < kWeakest; w++) {
      int best = -1;
      for (int j = kHeaderSymbols - 1; j >= 0; j--)
        if (h.eligible[j] && !taken[j] && (best < 0 || h.distance[j] < h.distance[best])) best = j;
      taken[best] = true;
      h.weakest[w] = best;
    }
    h.syndrome = uint16_t(crc16_bits(h.bits, 24) ^ received_crc(h.bits));
    auto found = [&](int a, int b, int c) {
      h.passing++;
      h.flipped[0] = a;
      h.flipped[1] = b;
      h.flipped[2] = c;
    };
    if (h.syndrome == 0) {
      h.passing = 1;
    } else {
      for (int i = 0; i < kHeaderSymbols; i++) {
        if (!h.eligible[i]) continue;
        const uint16_t rest = h.syndrome ^ columns_[h.flip[i]];
        if (rest == 0) found(i, -1, -1);
        for (int j = i + 1; j < kHeaderSymbols; j++)
          if (h.eligible[j] && rest == columns_[h.flip[j]]) found(i, j, -1);
      }
      for (int out = 0; out < kWeakest; out++) {
        int picked[3];
        int count = 0;
        uint16_t rest = h.syndrome;
        for (int w = 0; w < kWeakest; w++) {
          if (w == out) continue;
          picked[count++] = h.weakest[w];
          rest ^= columns_[h.flip[h.weakest[w]]];
        }
        if (rest == 0) found(picked[0], picked[1], picked[2]);
      }
    }
    // only a strong candidate may pass through a second choice
    h.crc_pass = h.passing == 1 && (strong || h.syndrome == 0);
    if (!h.crc_pass) {
      h.flipped[0] = h.flipped[1] = h.flipped[2] = -1;
      return h;
    }
    for (int f : h.flipped)
      if (f >= 0) h.bits[h.flip[f]] ^= 1;
    for (int b = 0; b < 12; b++) h.length = (h.length << 1) | h.bits[b];
    h.pass = h.length >= 1 && h.length <= 2000;
    return h;
  }

  void process(const FsDecision &d) {
    tokens.clear();
    events.clear();
    last_checked = false;
    Channel &s = channels_[d.channel];

    // Run of referenced decisions, up to the sync word's length
    const bool referenced = reference_flag && reference_flag(d.channel, (d.period - kReferenceLag) & 255);
    s.referenced = referenced ? std::min(s.referenced + 1, 16) : 0;

    // Correlator on the 10-bit phases
    const int phase = ((d.diff_phase + 32) >> 6) & 1023;
    int window[16];
    for (int i = 0; i < 15; i++) window[i] = s.phases[i];
    window[15] = phase;
    for (int i = 0; i < 14; i++) s.phases[i] = s.phases[i + 1];
    s.phases[14] = phase;
    s.fill = d.burst_start ? 0 : std::min(s.fill + 1, 16);
    int64_t cx = 0;
    int64_t cy = 0;
    int residuals = 0;
    for (int i = 0; i < 16; i++) {
      const int t = ((((window[i] + 8) >> 4) & 63) - 8 * kSyncWord[i]) & 63;
      cx += cos_[t];
      cy += sin_[t];
      residuals += ((window[i] - 128 * kSyncWord[i] + 512) & 1023) - 512;
    }
    const int64_t magnitude = cx * cx + cy * cy;
    const bool candidate = s.fill == 16 && magnitude >= 16 * int64_t(threshold) * threshold;
    last_candidate = candidate;
    last_magnitude = int(magnitude);
    last_strong = magnitude >= kStrongMagnitude;
    last_f_frame = int(wrap_signed(4 * residuals, 16));

    // Control
    const int index_next = d.burst_start ? 0 : (s.index + 1) & 15;
    const int search_step = std::min(s.search + 1, 255);
    int mode_next = s.mode;
    int search_next = s.search;
    bool lock = false;
    bool frame_end = false;
    bool expire = false;

    if (d.burst_start) {
      if (s.mode == kModeOpen) {
        Token token;
        token.kind = kAbort;
        token.channel = d.channel;
        tokens.push_back(token);
        events.push_back(kAborted);
      }
      mode_next = kModeSearch;
      search_next = 0;
      s.queue.clear();
    } else if (s.mode == kModeSearch) {
      if (!s.queue.empty() && s.queue.front().due == index_next) {
        const Entry head = s.queue.front();
        s.queue.pop_front();
        // The header is this decision and the 13 before it
        const HeaderCheck h = check_header(window + 2, head.f_frame, head.strong);
        last_checked = true;
        last_check = h;
        if (!h.eligible[13]) ineligible_checks++;
        if (h.passing > 1) refused_ambiguous++;
        if (h.crc_pass && !h.pass) refused_length++;
        if (h.passing == 1 && !h.crc_pass) refused_weak++;
        if (debug && !h.pass)
          std::printf("model check fail ch %d: syndrome %04x passing %d strong %d length %d\n", d.channel,
                      h.syndrome, h.passing, int(h.strong), h.length);
        auto field = [&](int first, int width) {
          int value = 0;
          for (int b = 0; b < width; b++) value = (value << 1) | h.bits[first + b];
          return value;
        };
        if (h.pass) {
          lock = true;
          if (h.flipped[0] >= 0) retries_taken++;
          if (h.flipped[1] >= 0 && h.flipped[2] < 0) pairs_taken++;
          if (h.flipped[2] >= 0) triples_taken++;
          const int codewords = (h.length + 248) / 249;
          const int payload_bits = 8 * (h.length + 6 * codewords);
          Token open;
          open.kind = kOpen;
          open.channel = d.channel;
          const bool victim = (victims >> d.channel) & 1;
          open.time_stamp = ring[(head.period - (victim ? kCancelDelay : 0)) & 255];
          open.reference = head.reference;
          open.length = h.length;
          open.frame_type = field(12, 4);
          open.frame_sequence = field(16, 8);
          open.timing = head.timing;
          open.frequency = head.f_frame;
          open.power = head.power;
          open.power_b = head.power_b;
          open.weights = head.weights;
          tokens.push_back(open);
          Token first;
          first.kind = kBits;
          first.channel = d.channel;
          first.bit_count = 2;
          first.bits = (h.bits[40] << 1) | h.bits[41];
          // b1 and b2 of symbol 13 as decided against f_frame: the margin goes to the bit its second choice
          // flips, if that is one of the two
          const int margin = std::min(15, h.distance[13] >> 8);
          const int weak = h.flip[13] - 39;
          first.reliability = (weak == 1 ? margin : 15) << 4 | (weak == 2 ? margin : 15);
          tokens.push_back(first);
          events.push_back(kLock);
          s.f_frame = head.f_frame;
          s.remaining = payload_bits - 2;
          s.queue.clear();
          mode_next = kModeOpen;
        } else {
          events.push_back(kCrcFailure);
        }
      }
      if (!lock && candidate && search_step <= search_length) {
        if (s.queue.size() == 4) {
          events.push_back(kOverflow);
        } else {
          Entry entry;
          entry.due = (index_next + 14) & 15;
          entry.period = d.period;
          entry.f_frame = last_f_frame;
          entry.strong = last_strong;
          entry.timing = d.timing;
          entry.power = d.power;
          entry.power_b = d.power_b;
          entry.weights = d.weights;
          entry.reference = s.referenced == 16;
          s.queue.push_back(entry);
        }
      }
      if (!lock) search_next = search_step;
    } else if (s.mode == kModeOpen) {
      // Each payload symbol has its own sector error against f_frame
      const int symbol_sectors = ((s.f_frame - d.frequency + 4096) & 0xFFFF) >> 13;
      const int fixed = remap_bits(d.bits, symbol_sectors);
      const int final_sector = (kGrayToSector[d.bits] - symbol_sectors + 8) & 7;
      const int reliability = symbol_reliability(weak_mask(final_sector, d.margin_up), d.margin);
      Token token;
      token.kind = kBits;
      token.channel = d.channel;
      if (s.remaining <= 3) {
        token.bit_count = s.remaining;
        token.bits = fixed >> (3 - s.remaining);
        token.reliability = reliability >> (4 * (3 - s.remaining));
        token.last = true;
        frame_end = true;
        mode_next = kModeSearch;
        search_next = 0;
      } else {
        token.bit_count = 3;
        token.bits = fixed;
        token.reliability = reliability;
        s.remaining -= 3;
      }
      tokens.push_back(token);
    }

    if (mode_next == kModeSearch && search_next >= search_length && s.queue.empty()) {
      expire = true;
      mode_next = kModeIdle;
    }
    bool release = frame_end;
    if (expire && (d.burst_start || s.release_pending)) release = true;
    if (d.burst_start) {
      s.release_pending = !expire;
    } else if (release) {
      s.release_pending = false;
    }
    if (release) events.push_back(kRelease);

    s.mode = mode_next;
    s.search = search_next;
    s.index = index_next;
  }

 private:
  enum Mode { kModeIdle = 0, kModeSearch = 1, kModeOpen = 2 };

  struct Entry {
    int due = 0;
    int f_frame = 0;
    bool strong = false;
    int period = 0;
    int timing = 0;
    int power = 0;
    int power_b = 0;
    int weights = 0;
    bool reference = false;
  };

  struct Channel {
    int phases[15] = {};
    int fill = 0;
    int mode = 0;
    int search = 0;
    bool release_pending = false;
    int index = 0;
    std::deque<Entry> queue;
    int f_frame = 0;
    int remaining = 0;
    int referenced = 0;
  };

  static uint16_t received_crc(const int *bits) {
    uint16_t value = 0;
    for (int b = 24; b < 40; b++) value = uint16_t((value << 1) | bits[b]);
    return value;
  }

  void clear_channel(int c) {
    Channel &s = channels_[c];
    s.fill = 0;
    s.mode = kModeIdle;
    s.search = 0;
    s.release_pending = false;
    s.index = 0;
    s.queue.clear();
    s.referenced = 0;
  }

  Channel channels_[kChannels];
  int cos_[64];
  int sin_[64];
  uint16_t columns_[40];
};

}  // namespace lrx_model
