#include <cmath>

#include "fi_model.h"

namespace fim {

static uint32_t atan32(int i) {
  return (uint32_t)std::llround(std::atan(std::ldexp(1.0, -i)) / (2 * M_PI) * 4294967296.0);
}

static uint64_t invgain32(int n) {
  double k = 1.0;
  for (int i = 0; i < n; i++) k *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  return (uint64_t)std::llround(4294967296.0 / k);
}

// vectoring mode of the shared cordic, angle input zero
void cordic_vector(int64_t x, int64_t y, int w, int iter, int angle_w, uint32_t& mag,
                   uint32_t& angle) {
  int g = 1;
  while ((1 << (g - 1)) < iter) g++;
  // g = ceil(log2(iter)) + 1
  g = 0;
  while ((1 << g) < iter) g++;
  g += 1;
  int zw = angle_w + g;
  uint64_t zmask = (uint64_t(1) << zw) - 1;
  int64_t xi, yi;
  uint64_t z;
  if (x < 0) {
    xi = -x * (int64_t(1) << g);
    yi = -y * (int64_t(1) << g);
    z = (uint64_t(1) << (zw - 1)) & zmask;
  } else {
    xi = x * (int64_t(1) << g);
    yi = y * (int64_t(1) << g);
    z = 0;
  }
  for (int i = 0; i < iter; i++) {
    int64_t a = (int64_t)((atan32(i) + (uint64_t(1) << (31 - zw))) >> (32 - zw));
    int d = yi < 0 ? 1 : -1;
    int64_t xn = xi - d * (yi >> i);
    int64_t yn = yi + d * (xi >> i);
    z = (uint64_t)((int64_t)z - d * a) & zmask;
    xi = xn;
    yi = yn;
  }
  uint64_t gain = (invgain32(iter) + (uint64_t(1) << (30 - w))) >> (31 - w);
  int dsh = g + w + 1;
  int64_t mx = (int64_t)(((__int128)xi * (int64_t)gain + ((__int128)1 << (dsh - 1))) >> dsh);
  int64_t lim = (int64_t(1) << w) - 1;
  mag = (uint32_t)(mx > lim ? lim : mx);
  angle = (uint32_t)(((z + (uint64_t(1) << (g - 1))) >> g) & ((uint64_t(1) << angle_w) - 1));
}

}  // namespace fim
