// reference models for the shared leaf modules, written from their
// definitions and called from the testbenches over DPI-C

#include <cmath>
#include <cstdint>
#include <vector>

namespace {

int64_t floor_shift(int64_t value, int shift) {
  // floor(value / 2^shift) without relying on signed shifts
  const int64_t divisor = int64_t{1} << shift;
  int64_t quotient = value / divisor;
  if ((value % divisor) != 0 && value < 0) quotient -= 1;
  return quotient;
}

int64_t saturate(int64_t value, int width) {
  const int64_t max = (int64_t{1} << (width - 1)) - 1;
  const int64_t min = -(int64_t{1} << (width - 1));
  if (value > max) return max;
  if (value < min) return min;
  return value;
}

std::vector<int> gold_pairs;

}  // namespace

extern "C" {

// complex product, conjugating b on request, rounded half up and saturated
void ref_cmul(int a_re, int a_im, int b_re, int b_im, int conj_b, int shift, int out_w,
              int* p_re, int* p_im) {
  const int64_t sign = conj_b ? -1 : 1;
  const int64_t re = int64_t{a_re} * b_re - sign * int64_t{a_im} * b_im;
  const int64_t im = sign * int64_t{a_re} * b_im + int64_t{a_im} * b_re;
  const int64_t half = shift > 0 ? (int64_t{1} << (shift - 1)) : 0;
  *p_re = static_cast<int>(saturate(floor_shift(re + half, shift), out_w));
  *p_im = static_cast<int>(saturate(floor_shift(im + half, shift), out_w));
}

// left shift that leaves the two top bits of a w-bit value different
void ref_norm(long long value, int w, long long* data, int* shift) {
  const uint64_t mask = (w == 64) ? ~uint64_t{0} : ((uint64_t{1} << w) - 1);
  const uint64_t bits = static_cast<uint64_t>(value) & mask;
  const int sign = static_cast<int>((bits >> (w - 1)) & 1);
  int count = 0;
  for (int b = w - 2; b >= 0; --b) {
    if (static_cast<int>((bits >> b) & 1) != sign) break;
    ++count;
  }
  *shift = count;
  uint64_t shifted = (bits << count) & mask;
  // back to a signed value
  int64_t result = static_cast<int64_t>(shifted);
  if ((shifted >> (w - 1)) & 1) result -= static_cast<int64_t>(mask) + 1;
  *data = result;
}

// exact reciprocal of a Q1.(w-1) mantissa, in units of the Q1.(w-1) lsb
double ref_recip(int mant, int w) {
  const double x = static_cast<double>(mant) / std::ldexp(1.0, w - 1);
  return std::ldexp(1.0 / x, w - 1);
}

// rotation of (x, y) by a fraction of a turn
void ref_rotate(double x, double y, double turns, double* out_x, double* out_y) {
  const double phi = 2.0 * M_PI * turns;
  *out_x = x * std::cos(phi) - y * std::sin(phi);
  *out_y = x * std::sin(phi) + y * std::cos(phi);
}

// magnitude and argument of (x, y), the argument in turns
void ref_vector(double x, double y, double* magnitude, double* turns) {
  *magnitude = std::hypot(x, y);
  *turns = std::atan2(y, x) / (2.0 * M_PI);
}

// bit-serial NR Gold sequence: c(n) = x1(n + Nc) + x2(n + Nc), pairs from
// c(2 first_pair) on
void ref_gold_prepare(int cinit, int first_pair, int npairs) {
  const int nc = 1600;
  const int nbits = 2 * (first_pair + npairs);
  const int total = nc + nbits + 31;
  std::vector<uint8_t> x1(total, 0);
  std::vector<uint8_t> x2(total, 0);
  x1[0] = 1;
  for (int i = 0; i < 31; ++i) x2[i] = (static_cast<unsigned>(cinit) >> i) & 1u;
  for (int n = 0; n + 31 < total; ++n) {
    x1[n + 31] = x1[n + 3] ^ x1[n];
    x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n];
  }
  gold_pairs.assign(npairs, 0);
  for (int m = 0; m < npairs; ++m) {
    const int n = 2 * (first_pair + m);
    const int c0 = x1[n + nc] ^ x2[n + nc];
    const int c1 = x1[n + 1 + nc] ^ x2[n + 1 + nc];
    gold_pairs[m] = c0 | (c1 << 1);
  }
}

int ref_gold_pair(int index) {
  if (index < 0 || index >= static_cast<int>(gold_pairs.size())) return -1;
  return gold_pairs[index];
}

}  // extern "C"
