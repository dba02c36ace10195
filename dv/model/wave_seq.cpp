#include <cmath>

#include "fi_wave.h"

namespace fiw {

double Rng::gauss() {
  double u1 = uniform();
  double u2 = uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

// pseudo-random sequence of clause 5.2.1
std::vector<uint8_t> gold(uint32_t c_init, int length, int offset) {
  const int nc = 1600;
  int total = nc + offset + length + 31;
  std::vector<uint8_t> x1(total), x2(total);
  for (int n = 0; n < 31; n++) {
    x1[n] = n == 0;
    x2[n] = (c_init >> n) & 1;
  }
  for (int n = 0; n + 31 < total; n++) {
    x1[n + 31] = x1[n + 3] ^ x1[n];
    x2[n + 31] = x2[n + 3] ^ x2[n + 2] ^ x2[n + 1] ^ x2[n];
  }
  std::vector<uint8_t> c(length);
  for (int n = 0; n < length; n++) c[n] = x1[n + offset + nc] ^ x2[n + offset + nc];
  return c;
}

// clause 7.4.2.2
std::vector<int> pss(int n_id2) {
  int x[127 + 7] = {0, 1, 1, 0, 1, 1, 1};
  for (int i = 0; i + 7 < 127 + 7; i++) x[i + 7] = (x[i + 4] + x[i]) % 2;
  std::vector<int> d(127);
  for (int n = 0; n < 127; n++) d[n] = 1 - 2 * x[(n + 43 * n_id2) % 127];
  return d;
}

// clause 7.4.2.3
std::vector<int> sss(int n_id1, int n_id2) {
  int x0[127 + 7] = {1, 0, 0, 0, 0, 0, 0};
  int x1[127 + 7] = {1, 0, 0, 0, 0, 0, 0};
  for (int i = 0; i + 7 < 127 + 7; i++) {
    x0[i + 7] = (x0[i + 4] + x0[i]) % 2;
    x1[i + 7] = (x1[i + 1] + x1[i]) % 2;
  }
  int m0 = 15 * (n_id1 / 112) + 5 * n_id2;
  int m1 = n_id1 % 112;
  std::vector<int> d(127);
  for (int n = 0; n < 127; n++)
    d[n] = (1 - 2 * x0[(n + m0) % 127]) * (1 - 2 * x1[(n + m1) % 127]);
  return d;
}

// clause 7.4.1.4.1
uint32_t pbch_dmrs_cinit(int n_id, int i_ssb, int n_hf, int l_max) {
  int ibar = l_max == 4 ? (i_ssb & 3) + 4 * n_hf : (i_ssb & 7);
  return (uint32_t)((1u << 11) * (ibar + 1) * (n_id / 4 + 1) + (1u << 6) * (ibar + 1) +
                    (n_id % 4));
}

std::vector<cd> qpsk_seq(uint32_t c_init, int first, int count) {
  std::vector<uint8_t> c = gold(c_init, 2 * count, 2 * first);
  std::vector<cd> r(count);
  const double a = 1.0 / std::sqrt(2.0);
  for (int m = 0; m < count; m++) r[m] = cd(a * (1 - 2 * c[2 * m]), a * (1 - 2 * c[2 * m + 1]));
  return r;
}

std::vector<cd> pbch_dmrs(int n_id, int i_ssb, int n_hf, int l_max) {
  return qpsk_seq(pbch_dmrs_cinit(n_id, i_ssb, n_hf, l_max), 0, 144);
}

// clause 7.4.1.1.1, the lambda-dependent form of later releases
uint32_t pdsch_dmrs_cinit(int n_slot_sym, int l, int n_id, int n_scid, int lambda) {
  uint64_t scid = lambda == 1 ? 1 - n_scid : n_scid;
  uint64_t v = (1ull << 17) * (uint64_t)(n_slot_sym + l + 1) * (uint64_t)(2 * n_id + 1) +
               (1ull << 17) * (uint64_t)(lambda / 2) + 2ull * n_id + scid;
  return (uint32_t)(v % (1ull << 31));
}

// clause 5.1, bit 0 of bits is b(0)
cd qam(uint32_t bits, int qm) {
  auto b = [&](int i) { return 1 - 2 * (int)((bits >> i) & 1); };
  switch (qm) {
    case 2:
      return cd(b(0), b(1)) / std::sqrt(2.0);
    case 4:
      return cd(b(0) * (2 - b(2)), b(1) * (2 - b(3))) / std::sqrt(10.0);
    case 6:
      return cd(b(0) * (4 - b(2) * (2 - b(4))), b(1) * (4 - b(3) * (2 - b(5)))) /
             std::sqrt(42.0);
    default:
      return cd(b(0) * (8 - b(2) * (4 - b(4) * (2 - b(6)))),
                b(1) * (8 - b(3) * (4 - b(5) * (2 - b(7))))) /
             std::sqrt(170.0);
  }
}

int Numerology::cp(int sym) const {
  int n = fft();
  int base = 9 * n / 128;
  if (scs) return sym == 0 ? base + n / 64 : base;
  return (sym == 0 || sym == 7) ? base + n / 128 : base;
}

int Numerology::sym_start(int sym) const {
  int t = 0;
  for (int l = 0; l < sym; l++) t += sym_len(l);
  return t;
}

int Numerology::slot_len() const { return sym_start(14); }

}  // namespace fiw
