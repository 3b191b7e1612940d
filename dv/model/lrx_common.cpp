// Shared arithmetic: helpers, CORDIC, GF(2^8), Reed-Solomon and frame coding
#include <algorithm>
#include <cmath>

#include "lrx_model.h"

namespace lrx {

int64_t wrap_signed(int64_t value, int width) {
  const uint64_t mask = (uint64_t(1) << width) - 1;
  uint64_t low = uint64_t(value) & mask;
  if (low >> (width - 1)) return int64_t(low) - (int64_t(1) << width);
  return int64_t(low);
}

int signed_width(int64_t value) {
  uint64_t magnitude = value >= 0 ? uint64_t(value) : ~uint64_t(value);
  int bits = 0;
  while (magnitude) {
    bits++;
    magnitude >>= 1;
  }
  return bits + 1;
}

int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

// Shared CORDIC, vector in IN_W + 8 bits with 6 guard bits, angle in 21 bits
namespace {

constexpr int CORDIC_ITERATIONS = 16;
constexpr int CORDIC_XY_GUARD = 6;
constexpr int CORDIC_ANGLE_BITS = 21;
constexpr int CORDIC_IN_W = 18;

struct CordicTable {
  std::array<int64_t, CORDIC_ITERATIONS> step{};
  CordicTable() {
    for (int k = 0; k < CORDIC_ITERATIONS; k++) {
      const int64_t full = std::llround(std::atan(std::ldexp(1.0, -k)) / (2.0 * M_PI) * 4294967296.0);
      step[k] = (full + (int64_t(1) << 10)) >> 11;
    }
  }
};

const CordicTable cordic_table;

}  // namespace

int cordic_angle(int64_t x, int64_t y) {
  constexpr int width = CORDIC_IN_W + 8;
  int64_t xr = x * (int64_t(1) << CORDIC_XY_GUARD);
  int64_t yr = y * (int64_t(1) << CORDIC_XY_GUARD);
  int64_t z = 0;
  if (x < 0) {
    xr = wrap_signed(-xr, width);
    yr = wrap_signed(-yr, width);
    z = int64_t(1) << (CORDIC_ANGLE_BITS - 1);
  }
  for (int k = 0; k < CORDIC_ITERATIONS; k++) {
    const int64_t xs = xr >> k;
    const int64_t ys = yr >> k;
    if (yr >= 0) {
      xr = wrap_signed(xr + ys, width);
      yr = wrap_signed(yr - xs, width);
      z = wrap_signed(z + cordic_table.step[k], CORDIC_ANGLE_BITS);
    } else {
      xr = wrap_signed(xr - ys, width);
      yr = wrap_signed(yr + xs, width);
      z = wrap_signed(z - cordic_table.step[k], CORDIC_ANGLE_BITS);
    }
  }
  return int(wrap_signed((z + 16) >> 5, 16));
}

// GF(2^8), primitive polynomial 0x11D, alpha = 2
namespace gf {
namespace {

struct Tables {
  std::array<uint8_t, 512> exp{};
  std::array<int, 256> log{};
  std::array<uint8_t, 256> inverse{};
  Tables() {
    int value = 1;
    for (int k = 0; k < 255; k++) {
      exp[k] = uint8_t(value);
      log[value] = k;
      value <<= 1;
      if (value & 0x100) value ^= 0x11D;
    }
    for (int k = 255; k < 512; k++) exp[k] = exp[k - 255];
    inverse[0] = 0;
    for (int a = 1; a < 256; a++) inverse[a] = exp[(255 - log[a]) % 255];
  }
};

const Tables tables;

}  // namespace

uint8_t mul(uint8_t a, uint8_t b) {
  if (a == 0 || b == 0) return 0;
  return tables.exp[tables.log[a] + tables.log[b]];
}

uint8_t inv(uint8_t a) { return tables.inverse[a]; }

uint8_t pow_alpha(int power) {
  int reduced = power % 255;
  if (reduced < 0) reduced += 255;
  return tables.exp[reduced];
}

}  // namespace gf

std::array<uint8_t, RS_PARITY> rs_syndromes(const uint8_t* codeword, int length) {
  std::array<uint8_t, RS_PARITY> syndrome{};
  for (int j = 0; j < RS_PARITY; j++) {
    const uint8_t root = gf::pow_alpha(j);
    uint8_t acc = 0;
    for (int k = 0; k < length; k++) acc = gf::mul(acc, root) ^ codeword[k];
    syndrome[j] = acc;
  }
  return syndrome;
}

int check_syndromes(int length) {
  if (length < 13) return 3;
  if (length < 75) return 2;
  return 1;
}

namespace {

uint8_t evaluate(const uint8_t* coefficients, int terms, uint8_t x) {
  uint8_t sum = 0;
  uint8_t power = 1;
  for (int j = 0; j < terms; j++) {
    sum ^= gf::mul(coefficients[j], power);
    power = gf::mul(power, x);
  }
  return sum;
}

int degree_of(const uint8_t* coefficients, int terms) {
  int degree = 0;
  for (int j = 0; j < terms; j++)
    if (coefficients[j]) degree = j;
  return degree;
}

// Degree indices p in 0..n-1 with locator(alpha^-p) = 0, increasing
std::vector<int> chien(const uint8_t* locator, int terms, int length) {
  std::vector<int> roots;
  for (int p = 0; p < length; p++)
    if (evaluate(locator, terms, gf::pow_alpha(-p)) == 0) roots.push_back(p);
  return roots;
}

}  // namespace

RsResult rs_decode(const RsJob& job) {
  RsDecodeDetail detail;
  return rs_decode(job, detail);
}

RsResult rs_decode(const RsJob& job, RsDecodeDetail& detail) {
  RsResult result;
  result.channel = job.channel;
  result.half = job.half;
  result.final_codeword = job.final_codeword;
  const auto& s = job.syndrome;
  detail = RsDecodeDetail{};

  bool all_zero = true;
  for (uint8_t v : s) all_zero = all_zero && v == 0;
  detail.zero = all_zero;
  if (all_zero) return result;

  // errors-only: inversionless Berlekamp-Massey, degrees 0..3
  std::array<uint8_t, 4> lambda{1, 0, 0, 0};
  std::array<uint8_t, 4> helper{1, 0, 0, 0};
  uint8_t gamma = 1;
  int length = 0;
  for (int r = 0; r < RS_PARITY; r++) {
    uint8_t delta = 0;
    for (int j = 0; j < 4; j++)
      if (r - j >= 0) delta ^= gf::mul(lambda[j], s[r - j]);
    std::array<uint8_t, 4> next{};
    for (int j = 0; j < 4; j++) next[j] = gf::mul(gamma, lambda[j]) ^ (j > 0 ? gf::mul(delta, helper[j - 1]) : 0);
    if (delta != 0 && 2 * length <= r) {
      helper = lambda;
      length = r + 1 - length;
      gamma = delta;
    } else {
      for (int j = 3; j > 0; j--) helper[j] = helper[j - 1];
      helper[0] = 0;
    }
    lambda = next;
  }
  std::array<uint8_t, 5> omega{};
  for (int k = 0; k < 3; k++)
    for (int j = 0; j <= k; j++) omega[k] ^= gf::mul(s[k - j], lambda[j]);
  if (length <= RS_T && degree_of(lambda.data(), 4) == length) {
    detail.plain_roots = chien(lambda.data(), 4, job.length);
    detail.plain_ok = int(detail.plain_roots.size()) == length;
  }

  // errata: erasure locator, then the remaining iterations, degrees 0..5
  const int check = check_syndromes(job.length);
  std::array<uint8_t, 6> errata{1, 0, 0, 0, 0, 0};
  std::array<uint8_t, 5> errata_omega{};
  if (job.erasure_enable) {
    const int f = std::min(job.erasure_count, RS_PARITY - check);
    detail.errata_run = true;
    detail.erasures = f;
    for (int k = 0; k < f; k++) {
      const uint8_t x = gf::pow_alpha(job.length - 1 - job.erasure_position[k]);
      for (int j = 5; j > 0; j--) errata[j] ^= gf::mul(x, errata[j - 1]);
    }
    std::array<uint8_t, 6> errata_helper = errata;
    uint8_t errata_gamma = 1;
    int errata_length = f;
    for (int r = f; r < RS_PARITY; r++) {
      uint8_t delta = 0;
      for (int j = 0; j < 6; j++)
        if (r - j >= 0) delta ^= gf::mul(errata[j], s[r - j]);
      std::array<uint8_t, 6> next{};
      for (int j = 0; j < 6; j++)
        next[j] = gf::mul(errata_gamma, errata[j]) ^ (j > 0 ? gf::mul(delta, errata_helper[j - 1]) : 0);
      if (delta != 0 && 2 * errata_length <= r + f) {
        errata_helper = errata;
        errata_length = r + 1 + f - errata_length;
        errata_gamma = delta;
      } else {
        for (int j = 5; j > 0; j--) errata_helper[j] = errata_helper[j - 1];
        errata_helper[0] = 0;
      }
      errata = next;
    }
    for (int k = 0; k < 5; k++)
      for (int j = 0; j <= k; j++) errata_omega[k] ^= gf::mul(s[k - j], errata[j]);
    detail.errata_length = errata_length;
    if (2 * errata_length - f <= RS_PARITY - check && degree_of(errata.data(), 6) == errata_length) {
      detail.errata_roots = chien(errata.data(), 6, job.length);
      detail.errata_ok = int(detail.errata_roots.size()) == errata_length;
    }
  }

  // selection
  bool nested = true;
  for (int p : detail.plain_roots)
    if (std::find(detail.errata_roots.begin(), detail.errata_roots.end(), p) == detail.errata_roots.end())
      nested = false;
  const uint8_t* locator = nullptr;
  const uint8_t* evaluator = nullptr;
  const std::vector<int>* roots = nullptr;
  if (detail.plain_ok && (!detail.errata_ok || nested)) {
    locator = lambda.data();
    evaluator = omega.data();
    roots = &detail.plain_roots;
  } else if (detail.plain_ok) {
    result.failed = true;
    result.conflict = true;
    return result;
  } else if (detail.errata_ok) {
    locator = errata.data();
    evaluator = errata_omega.data();
    roots = &detail.errata_roots;
    result.errata = true;
  } else {
    result.failed = true;
    return result;
  }

  // Forney, fcr = 0, with the derivative folded into the odd part of the locator
  const int terms = locator == lambda.data() ? 4 : 6;
  for (size_t k = 0; k < roots->size(); k++) {
    const int p = (*roots)[k];
    const uint8_t x = gf::pow_alpha(-p);
    const uint8_t numerator = evaluate(evaluator, 5, x);
    uint8_t denominator = 0;
    for (int j = 1; j < terms; j += 2) denominator ^= gf::mul(locator[j], gf::pow_alpha(-p * j));
    result.position[k] = uint8_t(job.length - 1 - p);
    result.value[k] = gf::mul(numerator, gf::inv(denominator));
  }
  result.count = int(roots->size());
  return result;
}

std::vector<uint8_t> rs_encode(const std::vector<uint8_t>& data) {
  // generator with roots alpha^0 .. alpha^5, highest degree first
  std::vector<uint8_t> generator{1};
  for (int j = 0; j < RS_PARITY; j++) {
    std::vector<uint8_t> next(generator.size() + 1, 0);
    const uint8_t root = gf::pow_alpha(j);
    for (size_t k = 0; k < generator.size(); k++) {
      next[k] ^= generator[k];
      next[k + 1] ^= gf::mul(generator[k], root);
    }
    generator = next;
  }
  std::vector<uint8_t> remainder(RS_PARITY, 0);
  for (uint8_t byte : data) {
    const uint8_t feedback = byte ^ remainder[0];
    for (int k = 0; k < RS_PARITY - 1; k++) remainder[k] = remainder[k + 1] ^ gf::mul(feedback, generator[k + 1]);
    remainder[RS_PARITY - 1] = gf::mul(feedback, generator[RS_PARITY]);
  }
  std::vector<uint8_t> codeword = data;
  codeword.insert(codeword.end(), remainder.begin(), remainder.end());
  return codeword;
}

// Frame coding
uint16_t crc16(const uint8_t* data, int length) {
  uint16_t crc = 0xFFFF;
  for (int k = 0; k < length; k++) {
    crc ^= uint16_t(data[k]) << 8;
    for (int bit = 0; bit < 8; bit++) crc = (crc & 0x8000) ? uint16_t((crc << 1) ^ 0x1021) : uint16_t(crc << 1);
  }
  return crc;
}

int scrambler_seed(int frame_type, int frame_sequence) { return 0x4000 | (frame_type << 8) | frame_sequence; }

std::vector<int> codeword_lengths(int length) {
  std::vector<int> lengths(length / RS_K, RS_K);
  if (length % RS_K) lengths.push_back(length % RS_K);
  return lengths;
}

int coded_length(int length) { return length + RS_PARITY * int(codeword_lengths(length).size()); }

}  // namespace lrx
