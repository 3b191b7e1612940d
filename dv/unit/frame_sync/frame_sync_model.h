// Reference model of the frame sync, written from the Frame sync section of the design specification
#pragma once

#include <cmath>
#include <algorithm>
#include <cstdio>
#include <cstdint>
#include <deque>
#include <vector>

#include "lrx_cordic_model.h"

namespace lrx_model {

constexpr int kSyncWord[16] = {2, 6, 3, 6, 5, 1, 0, 7, 3, 4, 0, 2, 2, 2, 0, 1};
constexpr int kSectorToGray[8] = {0, 1, 3, 2, 6, 7, 5, 4};
constexpr int kGrayToSector[8] = {0, 1, 3, 2, 7, 6, 4, 5};

enum TokenKind { kOpen = 0, kBits = 1, kAbort = 2 };
enum EventKind { kCrcFailure = 0, kOverflow = 1, kLock = 2, kAborted = 3, kRelease = 4 };

struct FsDecision {
  int channel = 0;
  bool burst_start = false;
  int period = 0;
  int bits = 0;
  int diff_phase = 0;
  int frequency = 0;
  int timing = 0;
  int power = 0;
};

struct Token {
  int kind = 0;
  int channel = 0;
  int bit_count = 0;
  int bits = 0;
  bool last = false;
  uint64_t time_stamp = 0;
  int length = 0;
  int frame_type = 0;
  int frame_sequence = 0;
  int timing = 0;
  int frequency = 0;
  int power = 0;

  bool operator==(const Token &o) const {
    return kind == o.kind && channel == o.channel && bit_count == o.bit_count && bits == o.bits &&
           last == o.last && time_stamp == o.time_stamp && length == o.length &&
           frame_type == o.frame_type && frame_sequence == o.frame_sequence &&
           timing == o.timing && frequency == o.frequency && power == o.power;
  }
};

inline int remap_bits(int bits, int sectors) {
  return kSectorToGray[(kGrayToSector[bits] - sectors + 8) & 7];
}

inline int round_half_away(double value) {
  return value >= 0 ? int(std::floor(value + 0.5)) : -int(std::floor(-value + 0.5));
}

inline uint16_t crc16_bits(const int *bits, int count) {
  uint16_t crc = 0xFFFF;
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
  // The weakest header symbols tried at their second choice, in every subset
  static constexpr int kRetrySymbols = 4;
  static constexpr int kVariants = 1 << kRetrySymbols;

  FrameSyncModel() {
    for (int t = 0; t < 64; t++) {
      cos_[t] = round_half_away(128.0 * std::cos(2.0 * M_PI * t / 64.0));
      sin_[t] = round_half_away(128.0 * std::sin(2.0 * M_PI * t / 64.0));
    }
    reset();
  }

  int threshold = 320;
  int search_length = 60;

  // Outputs of the last call
  std::vector<Token> tokens;
  std::vector<int> events;
  bool last_candidate = false;
  int last_magnitude = 0;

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
  int queued(int channel) const { return int(channels_[channel].queue.size()); }
  int fill(int channel) const { return channels_[channel].fill; }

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

  int retries_taken = 0;
  // Headers rejected because two passing retries read different bits
  int retries_ambiguous = 0;
  bool debug = false;

  void process(const FsDecision &d) {
    tokens.clear();
    events.clear();
    Channel &s = channels_[d.channel];

    // Correlator
    const int direction = ((d.diff_phase + 512) >> 10) & 63;
    int window[16];
    for (int i = 0; i < 15; i++) window[i] = s.phases[i];
    window[15] = direction;
    for (int i = 0; i < 14; i++) s.phases[i] = s.phases[i + 1];
    s.phases[14] = direction;
    s.fill = d.burst_start ? 0 : std::min(s.fill + 1, 16);
    int64_t cx = 0;
    int64_t cy = 0;
    for (int i = 0; i < 16; i++) {
      const int t = (window[i] - 8 * kSyncWord[i]) & 63;
      cx += cos_[t];
      cy += sin_[t];
    }
    const int64_t magnitude = cx * cx + cy * cy;
    const bool candidate = s.fill == 16 && magnitude >= 16 * int64_t(threshold) * threshold;
    last_candidate = candidate;
    last_magnitude = int(magnitude);
    const int angle = cordic_angle(cx * 32, cy * 32);
    const int sectors = ((angle - d.frequency + 4096) & 0xFFFF) >> 13;

    // Control
    const int index_next = d.burst_start ? 0 : (s.index + 1) & 15;
    const int search_step = std::min(s.search + 1, 255);
    int mode_next = s.mode;
    int search_next = s.search;
    bool lock = false;
    bool frame_end = false;
    bool expire = false;
    Entry head;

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
        head = s.queue.front();
        s.queue.pop_front();
        // Symbols oldest first, and their reliabilities by window position (0 newest)
        int raw[14];
        for (int m = 0; m < 14; m++) raw[m] = m < 13 ? s.history[m] : d.bits;
        int order[14];
        for (int p = 0; p < 14; p++) order[p] = p;
        std::stable_sort(order, order + 14, [&](int a, int b) {
          return reliability_at(s, d, a) < reliability_at(s, d, b);
        });
        int weakest[kRetrySymbols];
        for (int w = 0; w < kRetrySymbols; w++) weakest[w] = order[w];
        HeaderView variants[kVariants];
        for (int v = 0; v < kVariants; v++) {
          int symbols[14];
          for (int m = 0; m < 14; m++) symbols[m] = raw[m];
          for (int w = 0; w < kRetrySymbols; w++) {
            if (!((v >> w) & 1)) continue;
            const int position = weakest[w];
            const int m = 13 - position;
            const int step = up_at(s, d, position) ? 1 : 7;
            symbols[m] = kSectorToGray[(kGrayToSector[symbols[m]] + step) & 7];
          }
          variants[v] = read_header(symbols, head.sectors);
        }
        // Passing retries must all read the same 40 header bits
        bool retry_pass = false;
        bool retry_same = true;
        int first_pass = 0;
        for (int v = 1; v < kVariants; v++) {
          if (!variants[v].pass) continue;
          if (!retry_pass) {
            retry_pass = true;
            first_pass = v;
          } else if (!std::equal(variants[v].bits, variants[v].bits + 40, variants[first_pass].bits)) {
            retry_same = false;
          }
        }
        const bool pass = variants[0].pass || (retry_pass && retry_same);
        if (retry_pass && !retry_same) retries_ambiguous++;
        const int chosen = variants[0].pass ? 0 : first_pass;
        if (pass && chosen != 0) retries_taken++;
        if (debug && !pass) {
          std::printf("model check fail ch %d: pass %d weakest", d.channel, variants[0].pass);
          for (int w = 0; w < kRetrySymbols; w++)
            std::printf(" %d(%d)", weakest[w], reliability_at(s, d, weakest[w]));
          std::printf(" rel");
          for (int p = 0; p < 14; p++) std::printf(" %d", reliability_at(s, d, p));
          std::printf("\n");
        }
        const HeaderView &view = variants[chosen];
        const int *header = view.bits;
        auto field = [&](int first, int width) {
          int value = 0;
          for (int b = 0; b < width; b++) value = (value << 1) | header[first + b];
          return value;
        };
        const int length = field(0, 12);
        if (pass) {
          lock = true;
          const int codewords = (length + 248) / 249;
          const int payload_bits = 8 * (length + 6 * codewords);
          Token open;
          open.kind = kOpen;
          open.channel = d.channel;
          open.time_stamp = ring[head.period];
          open.length = length;
          open.frame_type = field(12, 4);
          open.frame_sequence = field(16, 8);
          open.timing = head.timing;
          open.frequency = head.frequency;
          open.power = head.power;
          tokens.push_back(open);
          Token first;
          first.kind = kBits;
          first.channel = d.channel;
          first.bit_count = 2;
          first.bits = (header[40] << 1) | header[41];
          tokens.push_back(first);
          events.push_back(kLock);
          s.frame_frequency = head.frequency;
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
          entry.sectors = sectors;
          entry.period = d.period;
          entry.frequency = int(wrap_signed(d.frequency + 8192 * sectors, 16));
          entry.timing = d.timing;
          entry.power = d.power;
          s.queue.push_back(entry);
        }
      }
      if (!lock) search_next = search_step;
    } else if (s.mode == kModeOpen) {
      // Each payload symbol has its own sector error against the lock
      const int symbol_sectors = ((s.frame_frequency - d.frequency + 4096) & 0xFFFF) >> 13;
      const int fixed = remap_bits(d.bits, symbol_sectors);
      Token token;
      token.kind = kBits;
      token.channel = d.channel;
      if (s.remaining <= 3) {
        token.bit_count = s.remaining;
        token.bits = fixed >> (3 - s.remaining);
        token.last = true;
        frame_end = true;
        mode_next = kModeSearch;
        search_next = 0;
      } else {
        token.bit_count = 3;
        token.bits = fixed;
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
    for (int m = 0; m < 12; m++) s.history[m] = s.history[m + 1];
    s.history[12] = d.bits;
    for (int p = 12; p > 0; p--) {
      s.reliability[p] = s.reliability[p - 1];
      s.up[p] = s.up[p - 1];
    }
    s.reliability[0] = reliability_of(d);
    s.up[0] = up_of(d);
  }

 private:
  enum Mode { kModeIdle = 0, kModeSearch = 1, kModeOpen = 2 };

  struct Entry {
    int due = 0;
    int sectors = 0;
    int period = 0;
    int frequency = 0;
    int timing = 0;
    int power = 0;
  };

  struct Channel {
    int phases[15] = {};
    int fill = 0;
    int mode = 0;
    int search = 0;
    bool release_pending = false;
    int index = 0;
    int history[13] = {};
    std::deque<Entry> queue;
    int frame_frequency = 0;
    int remaining = 0;
    // Position p holds the decision p + 1 back from the newest
    int reliability[13] = {};
    bool up[13] = {};
  };

  struct HeaderView {
    int bits[42] = {};
    bool pass = false;
  };

  static int sector_offset(const FsDecision &d) {
    return ((d.diff_phase - d.frequency + 4096) & 0xFFFF) & 0x1FFF;
  }
  static bool up_of(const FsDecision &d) { return sector_offset(d) >= 4096; }
  static int reliability_of(const FsDecision &d) {
    const int offset = sector_offset(d);
    const int distance = up_of(d) ? 8192 - offset : offset;
    return distance >= 4096 ? 255 : distance >> 4;
  }
  static int reliability_at(const Channel &s, const FsDecision &d, int position) {
    return position == 0 ? reliability_of(d) : s.reliability[position - 1];
  }
  static bool up_at(const Channel &s, const FsDecision &d, int position) {
    return position == 0 ? up_of(d) : s.up[position - 1];
  }

  static HeaderView read_header(const int *symbols, int sectors) {
    HeaderView view;
    for (int m = 0; m < 14; m++) {
      const int fixed = remap_bits(symbols[m], sectors);
      view.bits[3 * m] = (fixed >> 2) & 1;
      view.bits[3 * m + 1] = (fixed >> 1) & 1;
      view.bits[3 * m + 2] = fixed & 1;
    }
    int length = 0;
    for (int b = 0; b < 12; b++) length = (length << 1) | view.bits[b];
    int received = 0;
    for (int b = 24; b < 40; b++) received = (received << 1) | view.bits[b];
    view.pass = crc16_bits(view.bits, 24) == received && length >= 1 && length <= 2000;
    return view;
  }

  void clear_channel(int c) {
    Channel &s = channels_[c];
    s.fill = 0;
    s.mode = kModeIdle;
    s.search = 0;
    s.release_pending = false;
    s.index = 0;
    s.queue.clear();
  }

  Channel channels_[kChannels];
  int cos_[64];
  int sin_[64];
};

}  // namespace lrx_model
