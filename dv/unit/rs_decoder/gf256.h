// GF(2^8) reference arithmetic and RS(255, 249) encoder, fcr 0, polynomial 0x11D
#pragma once

#include <cstdint>
#include <vector>

namespace gf256 {

constexpr int kParity = 6;

struct Field {
  uint8_t exp[512];
  int log[256];
  Field() {
    int x = 1;
    for (int i = 0; i < 255; i++) {
      exp[i] = static_cast<uint8_t>(x);
      log[x] = i;
      x <<= 1;
      if (x & 0x100) x ^= 0x11D;
    }
    for (int i = 255; i < 512; i++) exp[i] = exp[i - 255];
    log[0] = -1;
  }
  uint8_t mul(uint8_t a, uint8_t b) const {
    if (a == 0 || b == 0) return 0;
    return exp[log[a] + log[b]];
  }
  uint8_t inv(uint8_t a) const { return exp[(255 - log[a]) % 255]; }
  uint8_t pow_alpha(int e) const { return exp[((e % 255) + 255) % 255]; }
};

inline const Field& field() {
  static Field f;
  return f;
}

// S_j = r(alpha^j), first byte is the highest-degree coefficient
inline std::vector<uint8_t> syndromes(const std::vector<uint8_t>& word) {
  const Field& f = field();
  std::vector<uint8_t> s(kParity, 0);
  for (int j = 0; j < kParity; j++) {
    uint8_t acc = 0;
    for (uint8_t b : word) acc = f.mul(acc, f.exp[j]) ^ b;
    s[j] = acc;
  }
  return s;
}

// Systematic encoder: data then six parity bytes
inline std::vector<uint8_t> encode(const std::vector<uint8_t>& data) {
  const Field& f = field();
  // g(x) = prod (x + alpha^j), g[0] is the x^6 coefficient
  std::vector<uint8_t> g = {1};
  for (int j = 0; j < kParity; j++) {
    std::vector<uint8_t> next(g.size() + 1, 0);
    for (size_t i = 0; i < g.size(); i++) {
      next[i] ^= g[i];
      next[i + 1] ^= f.mul(g[i], f.exp[j]);
    }
    g = next;
  }
  std::vector<uint8_t> remainder(kParity, 0);
  for (uint8_t d : data) {
    uint8_t feedback = d ^ remainder[0];
    for (int i = 0; i < kParity - 1; i++) remainder[i] = remainder[i + 1] ^ f.mul(feedback, g[i + 1]);
    remainder[kParity - 1] = f.mul(feedback, g[kParity]);
  }
  std::vector<uint8_t> word = data;
  word.insert(word.end(), remainder.begin(), remainder.end());
  return word;
}

// Solve a square system over GF(2^8) by elimination; false if singular
inline bool solve(std::vector<std::vector<uint8_t>> m, std::vector<uint8_t>& x) {
  const Field& f = field();
  const size_t n = m.size();
  for (size_t c = 0; c < n; c++) {
    size_t pivot = n;
    for (size_t r = c; r < n; r++) {
      if (m[r][c]) {
        pivot = r;
        break;
      }
    }
    if (pivot == n) return false;
    std::swap(m[c], m[pivot]);
    uint8_t scale = f.inv(m[c][c]);
    for (auto& v : m[c]) v = f.mul(v, scale);
    for (size_t r = 0; r < n; r++) {
      if (r != c && m[r][c]) {
        uint8_t factor = m[r][c];
        for (size_t k = 0; k <= n; k++) m[r][k] ^= f.mul(factor, m[c][k]);
      }
    }
  }
  x.resize(n);
  for (size_t r = 0; r < n; r++) x[r] = m[r][n];
  return true;
}

}  // namespace gf256
