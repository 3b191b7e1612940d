// Packing of the frame sync's decision and token ports for the C++ benches
#pragma once

#include <cstdint>
#include <cstdio>
#include <string>

#include "frame_sync_model.h"

namespace lrx_model {

template <typename Wide>
void set_field(Wide &word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      word[index / 32] |= mask;
    } else {
      word[index / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t get_field(const Wide &word, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    const int index = lsb + bit;
    value |= uint64_t((word[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

// Packed weights_t of a mask, shifted antenna and shift; a single antenna takes no shift
inline int weights_code(int mask, int shifted, int shift) {
  if (mask != 3) shifted = shift = 0;
  return mask << 4 | shifted << 3 | shift;
}

// weights_t is 6 bits (mask 2, shifted 1, shift 3), carried here as one code.
// decision_t, LSB first: weights 6, power A 16, power B 16, timing 16, frequency 16,
// diff_phase 16, margin_up 1, margin 4, bits 3, period 8, burst_start 1, channel 4
template <typename Wide>
void pack_decision(Wide &word, const FsDecision &d) {
  set_field(word, 0, 6, d.weights);
  set_field(word, 6, 16, uint16_t(d.power));
  set_field(word, 22, 16, uint16_t(d.power_b));
  set_field(word, 38, 16, uint16_t(d.timing));
  set_field(word, 54, 16, uint16_t(d.frequency));
  set_field(word, 70, 16, uint16_t(d.diff_phase));
  set_field(word, 86, 1, d.margin_up);
  set_field(word, 87, 4, d.margin);
  set_field(word, 91, 3, d.bits);
  set_field(word, 94, 8, d.period);
  set_field(word, 102, 1, d.burst_start);
  set_field(word, 103, 4, d.channel);
}

// frame_token_t, LSB first: reference 1, weights 6, power A 16, power B 16, frequency 16,
// timing 16, sequence 8, type 4, length 12, time stamp 64, last 1, reliability 3 x 4, bits 3,
// bit_count 2, channel 4, kind 2
template <typename Wide>
Token unpack_token(const Wide &word) {
  Token t;
  t.reference = get_field(word, 0, 1);
  t.weights = int(get_field(word, 1, 6));
  t.power = int(get_field(word, 7, 16));
  t.power_b = int(get_field(word, 23, 16));
  t.frequency = int(wrap_signed(int64_t(get_field(word, 39, 16)), 16));
  t.timing = int(get_field(word, 55, 16));
  t.frame_sequence = int(get_field(word, 71, 8));
  t.frame_type = int(get_field(word, 79, 4));
  t.length = int(get_field(word, 83, 12));
  t.time_stamp = get_field(word, 95, 64);
  t.last = get_field(word, 159, 1);
  t.reliability = int(get_field(word, 160, 12));
  t.bits = int(get_field(word, 172, 3));
  t.bit_count = int(get_field(word, 175, 2));
  t.channel = int(get_field(word, 177, 4));
  t.kind = int(get_field(word, 181, 2));
  return t;
}

// Bits tokens carry no header fields
inline Token normalize(Token t) {
  if (t.kind != kOpen) {
    t.time_stamp = 0;
    t.length = t.frame_type = t.frame_sequence = t.timing = t.frequency = t.power = 0;
    t.power_b = t.weights = 0;
    t.reference = false;
  }
  if (t.kind != kBits) {
    t.bit_count = 0;
    t.bits = 0;
    t.last = false;
  }
  return t;
}

inline std::string describe(const Token &t) {
  char text[300];
  std::snprintf(text, sizeof text,
                "kind %d ch %d count %d bits %d reliability %d,%d,%d last %d len %d type %d seq %d freq %d "
                "timing %d power %d,%d weights %02x reference %d stamp %llu",
                t.kind, t.channel, t.bit_count, t.bits, reliability_of(t, 2), reliability_of(t, 1),
                reliability_of(t, 0), t.last, t.length, t.frame_type,
                t.frame_sequence, t.frequency, t.timing, t.power, t.power_b, t.weights, int(t.reference),
                (unsigned long long)t.time_stamp);
  return text;
}

}  // namespace lrx_model
