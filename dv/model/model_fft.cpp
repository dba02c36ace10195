#include <cmath>

#include "fi_model.h"

namespace fim {

static int32_t tw_c0[513];
static int32_t tw_s0[513];

static void tw_init() {
  static bool ready = false;
  if (ready) return;
  for (int i = 0; i <= 512; i++) {
    tw_c0[i] = (int32_t)std::lround(16384.0 * std::cos(2 * M_PI * i / 4096.0));
    tw_s0[i] = (int32_t)std::lround(16384.0 * std::sin(2 * M_PI * i / 4096.0));
  }
  ready = true;
}

void twiddle(int m, int32_t& c_out, int32_t& s_out) {
  tw_init();
  m &= 4095;
  int q = m / 1024;
  int r = m % 1024;
  int32_t c, s;
  if (r <= 512) {
    c = tw_c0[r];
    s = tw_s0[r];
  } else {
    c = tw_s0[1024 - r];
    s = tw_c0[1024 - r];
  }
  switch (q) {
    case 0:
      c_out = c;
      s_out = s;
      break;
    case 1:
      c_out = -s;
      s_out = c;
      break;
    case 2:
      c_out = -c;
      s_out = -s;
      break;
    default:
      c_out = s;
      s_out = -c;
      break;
  }
}

static int bitlen(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

static int bitrev(int p, int k) {
  int r = 0;
  for (int i = 0; i < k; i++) r |= ((p >> i) & 1) << (k - 1 - i);
  return r;
}

// transform of one antenna window, y with lsb weight 2^5 at bit-reversed positions undone
static void pipeline(const std::vector<Cplx16>& x, int k, std::vector<int64_t>& yre,
                     std::vector<int64_t>& yim) {
  int n = 1 << k;
  int h0 = 12 - k;
  // input lsb weight exponent of each stage, from the format table
  static const int lsb_of[12] = {0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5};
  int shift = h0 - lsb_of[h0];
  std::vector<int64_t> vr(n), vi(n);
  for (int p = 0; p < n; p++) {
    vr[p] = (int64_t)x[p].re * (int64_t(1) << shift);
    vi[p] = (int64_t)x[p].im * (int64_t(1) << shift);
  }
  bool single = (k & 1) != 0;
  for (int h = h0; h <= 11; h++) {
    int d = 1 << (11 - h);
    bool bf2 = (h & 1) && !(single && h == h0);
    for (int base = 0; base < n; base += 2 * d) {
      bool odd_block = ((base / (2 * d)) & 1) != 0;
      for (int j = 0; j < d; j++) {
        int64_t ar = vr[base + j], ai = vi[base + j];
        int64_t br = vr[base + d + j], bi = vi[base + d + j];
        if (bf2 && odd_block) {
          int64_t t = br;
          br = bi;
          bi = -t;
        }
        vr[base + j] = ar + br;
        vi[base + j] = ai + bi;
        vr[base + d + j] = ar - br;
        vi[base + d + j] = ai - bi;
      }
    }
    if ((h & 1) && h <= 9) {
      for (int p = 0; p < n; p++) {
        int m;
        if (single && h == h0) {
          int u = (p % (2 * d)) >= d ? 1 : 0;
          m = (p % d) * u * (1 << h);
        } else {
          static const int e_of[4] = {0, 2, 1, 3};
          int q = (p % (4 * d)) / d;
          m = (p % d) * e_of[q] * (1 << (h - 1));
        }
        int32_t c, s;
        twiddle(m & 4095, c, s);
        int64_t re = (vr[p] * c + vi[p] * s + (1 << 14)) >> 15;
        int64_t im = (vi[p] * c - vr[p] * s + (1 << 14)) >> 15;
        vr[p] = re;
        vi[p] = im;
      }
    }
  }
  yre.assign(n, 0);
  yim.assign(n, 0);
  for (int p = 0; p < n; p++) {
    int bin = bitrev(p, k);
    yre[bin] = vr[p];
    yim[bin] = vi[p];
  }
}

void fft_page(const std::vector<Cplx16> x[4], int k, uint32_t ramp, uint32_t cpe, int n_prb,
              Page& page) {
  int n = 1 << k;
  int nsc = 12 * n_prb;
  for (int a = 0; a < 4; a++) page.word[a].assign(nsc, Cplx16());
  for (int a = 0; a < 4; a++) {
    uint64_t energy = 0;
    for (int i = 0; i < n; i++)
      energy += (uint64_t)((int64_t)x[a][i].re * x[a][i].re + (int64_t)x[a][i].im * x[a][i].im);
    int l = bitlen(energy);
    int mm = (l + k + 1) / 2;
    int t = mm - k - 8;
    if (t < -8) t = -8;
    page.exp[a] = t + k - 7;

    std::vector<int64_t> yre, yim;
    pipeline(x[a], k, yre, yim);
    for (int addr = 0; addr < nsc; addr++) {
      int bin = addr - 6 * n_prb;
      int idx = (bin + n) % n;
      int64_t wr, wi;
      if (t > 0) {
        wr = clamp((yre[idx] + (int64_t(1) << (t - 1))) >> t, -32768, 32767);
        wi = clamp((yim[idx] + (int64_t(1) << (t - 1))) >> t, -32768, 32767);
      } else {
        wr = clamp(yre[idx] * (int64_t(1) << -t), -32768, 32767);
        wi = clamp(yim[idx] * (int64_t(1) << -t), -32768, 32767);
      }
      uint32_t phi = (uint32_t)((int64_t)(ramp & 0xfffff) * bin + (int64_t)(cpe & 0xffff) * 16) &
                     0xfffff;
      int m = (int)(((phi + 128) >> 8) & 4095);
      int32_t c, s;
      twiddle(m, c, s);
      Cplx16 out;
      out.re = (int32_t)clamp((wr * c - wi * s + (1 << 13)) >> 14, -32768, 32767);
      out.im = (int32_t)clamp((wi * c + wr * s + (1 << 13)) >> 14, -32768, 32767);
      page.word[a][addr] = out;
    }
  }
  page.tref = (int)((ramp >> 10) & 1023);
}

}  // namespace fim
