// Bit-true model of the shared vectoring CORDIC (18-bit inputs, 16-bit angle)
#pragma once

#include <cmath>
#include <cstdint>

namespace lrx_model {

inline int64_t wrap_signed(int64_t value, int width) {
  const int64_t mask = (int64_t(1) << width) - 1;
  int64_t low = value & mask;
  if (low >> (width - 1)) low -= int64_t(1) << width;
  return low;
}

// Angle of (x, y) in units of 2**-16 turn, as the CORDIC rounds it
inline int cordic_angle(int64_t x, int64_t y) {
  const int iterations = 16;
  const int xy_guard = 6;
  const int xy_width = 18 + 2 + xy_guard;
  const int angle_guard = 5;
  const int z_width = 16 + angle_guard;
  const int64_t z_mask = (int64_t(1) << z_width) - 1;
  int64_t xr = x * (int64_t(1) << xy_guard);
  int64_t yr = y * (int64_t(1) << xy_guard);
  int64_t z = 0;
  if (x < 0) {
    xr = -xr;
    yr = -yr;
    z = int64_t(1) << (z_width - 1);
  }
  for (int shift = 0; shift < iterations; shift++) {
    const int64_t table = std::llround(std::atan(std::ldexp(1.0, -shift)) /
                                       (2.0 * M_PI) * 4294967296.0);
    const int64_t step = (table + (int64_t(1) << (32 - z_width - 1))) >> (32 - z_width);
    const int64_t x_shifted = xr >> shift;
    const int64_t y_shifted = yr >> shift;
    if (yr >= 0) {
      xr = wrap_signed(xr + y_shifted, xy_width);
      yr = wrap_signed(yr - x_shifted, xy_width);
      z = (z + step) & z_mask;
    } else {
      xr = wrap_signed(xr - y_shifted, xy_width);
      yr = wrap_signed(yr + x_shifted, xy_width);
      z = (z - step) & z_mask;
    }
  }
  const int64_t rounded = (z + (int64_t(1) << (angle_guard - 1))) & z_mask;
  return int(wrap_signed(rounded >> angle_guard, 16));
}

}  // namespace lrx_model
