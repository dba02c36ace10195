#include <algorithm>
#include <cmath>

#include "fi_model.h"
#include "fi_wave.h"

namespace fim {

namespace {

int64_t sat(int64_t v, int n) {
  int64_t hi = (int64_t(1) << (n - 1)) - 1;
  return clamp(v, -hi - 1, hi);
}

int bitlen(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

int64_t shr(int64_t v, int s) { return s >= 0 ? v >> s : v * (int64_t(1) << -s); }

// log2 of a mantissa in [2^15, 2^16) over 2^15, Q0.12
int64_t lg(int64_t m) {
  static int64_t lt[33];
  static bool ready = false;
  if (!ready) {
    for (int i = 0; i <= 32; i++) lt[i] = (int64_t)std::floor(4096.0 * std::log2(1.0 + i / 32.0) + 0.5);
    ready = true;
  }
  int i = (int)((m >> 10) & 31);
  int64_t f = m & 1023;
  return lt[i] + (((lt[i + 1] - lt[i]) * f + 512) >> 10);
}

// a level in log2 Q.12 as dB in signed Q8.8
int64_t db(int64_t l) { return sat((l * 49321 + (1 << 17)) >> 18, 16); }

struct C64 {
  int64_t re = 0, im = 0;
};

}  // namespace

SsbResult ssb_job(const Job& job, const Page* pg[4]) {
  SsbResult res;
  int common = -1000;
  for (int s = 0; s < 4; s++)
    for (int a = 0; a < 4; a++) common = std::max(common, pg[s]->exp[a]);
  res.common = common;

  // scaled words, symbol s, ssb subcarrier k, antenna a
  auto word = [&](int s, int k, int a) {
    const Cplx16& w = pg[s]->word[a][job.kssb + k];
    int d = common - pg[s]->exp[a];
    C64 v;
    if (d == 0) {
      v.re = w.re;
      v.im = w.im;
    } else if (d <= 16) {
      v.re = (w.re + (1 << (d - 1))) >> d;
      v.im = (w.im + (1 << (d - 1))) >> d;
    }
    return v;
  };

  // sss
  std::vector<int> pss = fiw::pss(job.nid2);
  int64_t zr[127], zi[127];
  uint64_t energy = 0;
  for (int n = 0; n < 127; n++) {
    int64_t nr = 0, ni = 0;
    for (int a = 0; a < 4; a++) {
      C64 y0 = word(0, 56 + n, a), y2 = word(2, 56 + n, a);
      nr += y2.re * y0.re + y2.im * y0.im;
      ni += y2.re * y0.im - y2.im * y0.re;
      energy += (uint64_t)(y2.re * y2.re + y2.im * y2.im);
    }
    zr[n] = pss[n] * ((nr + (1 << 15)) >> 16);
    zi[n] = pss[n] * ((ni + (1 << 15)) >> 16);
  }
  int lo = job.nid1v ? job.nid1 : 0;
  int hi = job.nid1v ? job.nid1 : 335;
  uint64_t best = 0;
  int nid1 = lo;
  bool found = false;
  for (int c = lo; c <= hi; c++) {
    std::vector<int> d = fiw::sss(c, job.nid2);
    int64_t cr = 0, ci = 0;
    for (int n = 0; n < 127; n++) {
      cr += d[n] * zr[n];
      ci += d[n] * zi[n];
    }
    int64_t fr = cr >> 6, fi = ci >> 6;
    uint64_t metric = (uint64_t)(fr * fr + fi * fi);
    if (!found || metric > best) {
      best = metric;
      nid1 = c;
      found = true;
    }
  }
  res.nid1 = nid1;
  res.sss_metric = best;
  res.sss_energy = energy;

  // pbch dmrs hypotheses
  int nid = 3 * nid1 + job.nid2;
  int v = nid % 4;
  int dmrs_sym[144], dmrs_k[144];
  for (int m = 0; m < 144; m++) {
    if (m < 60) {
      dmrs_sym[m] = 1;
      dmrs_k[m] = v + 4 * m;
    } else if (m < 84) {
      int i = m - 60;
      if (i >= 12) i += 36;
      dmrs_sym[m] = 2;
      dmrs_k[m] = v + 4 * i;
    } else {
      dmrs_sym[m] = 3;
      dmrs_k[m] = v + 4 * (m - 84);
    }
  }
  uint64_t best_score = 0;
  int best_h = 0;
  std::vector<C64> u_best(144 * 4);
  for (int h = 0; h < 8; h++) {
    uint32_t cinit = (uint32_t)((1u << 11) * (h + 1) * (nid / 4 + 1) + (1u << 6) * (h + 1) + v);
    std::vector<uint8_t> c = fiw::gold(cinit, 288, 0);
    std::vector<C64> u(144 * 4);
    for (int m = 0; m < 144; m++) {
      int cre = 1 - 2 * c[2 * m], cim = 1 - 2 * c[2 * m + 1];
      for (int a = 0; a < 4; a++) {
        C64 y = word(dmrs_sym[m], dmrs_k[m], a);
        u[m * 4 + a] = {cre * y.re + cim * y.im, cre * y.im - cim * y.re};
      }
    }
    uint64_t score = 0;
    for (int g = 0; g < 36; g++)
      for (int a = 0; a < 4; a++) {
        int64_t gr = 0, gi = 0;
        for (int q = 0; q < 4; q++) {
          gr += u[(4 * g + q) * 4 + a].re;
          gi += u[(4 * g + q) * 4 + a].im;
        }
        int64_t sr = sat(gr >> 3, 16), si = sat(gi >> 3, 16);
        score += (uint64_t)(sr * sr + si * si);
      }
    if (h == 0 || score > best_score) {
      best_score = score;
      best_h = h;
      u_best = u;
    }
  }
  res.score = best_score;
  if (job.lmax8) {
    res.ssb_index = best_h;
    res.hf = 0;
    res.hf_known = 0;
  } else {
    res.ssb_index = best_h % 4;
    res.hf = best_h / 4;
    res.hf_known = 1;
  }

  // channel and noise
  C64 havg[60][4];
  uint64_t s_noise = 0, g_sum = 0;
  for (int i = 0; i < 60; i++)
    for (int a = 0; a < 4; a++) {
      C64 u1 = u_best[i * 4 + a], u3 = u_best[(84 + i) * 4 + a];
      int64_t h1r = sat(u1.re >> 1, 16), h1i = sat(u1.im >> 1, 16);
      int64_t h3r = sat(u3.re >> 1, 16), h3i = sat(u3.im >> 1, 16);
      int64_t dr = (h1r - h3r) >> 1, di = (h1i - h3i) >> 1;
      havg[i][a] = {(h1r + h3r) >> 1, (h1i + h3i) >> 1};
      s_noise += (uint64_t)(dr * dr + di * di);
      g_sum += (uint64_t)(havg[i][a].re * havg[i][a].re + havg[i][a].im * havg[i][a].im);
    }
  res.s_noise = s_noise;
  res.g_sum = g_sum;
  int b_s = bitlen(s_noise);
  int ts = b_s - 16;
  int64_t sm = s_noise ? shr((int64_t)s_noise, ts) : 0;

  // equalization in the order of the pbch mapping
  int idx = 0;
  for (int s = 1; s <= 3; s++) {
    for (int k = 0; k < 240; k++) {
      if (s == 2 && k >= 48 && k < 192) continue;
      if (k % 4 == v) continue;
      C64 h[4];
      for (int a = 0; a < 4; a++) {
        if (k < v) {
          h[a] = havg[0][a];
        } else if (k > v + 236) {
          h[a] = havg[59][a];
        } else {
          int i = (k - v) / 4 + 1;
          int w = (k - v) % 4;
          h[a] = {((4 - w) * havg[i - 1][a].re + w * havg[i][a].re) >> 2,
                  ((4 - w) * havg[i - 1][a].im + w * havg[i][a].im) >> 2};
        }
      }
      int64_t nr = 0, ni = 0;
      uint64_t g = 0;
      for (int a = 0; a < 4; a++) {
        C64 y = word(s, k, a);
        nr += h[a].re * y.re + h[a].im * y.im;
        ni += h[a].re * y.im - h[a].im * y.re;
        g += (uint64_t)(h[a].re * h[a].re + h[a].im * h[a].im);
      }
      int64_t xr = 0, xi = 0, sinr = -32768;
      if (g != 0) {
        int t = bitlen(g) - 16;
        int64_t gm = shr((int64_t)g, t);
        int64_t r = (int64_t(1) << 31) / gm;
        int64_t nsr = sat(shr(nr, t + 3), 20), nsi = sat(shr(ni, t + 3), 20);
        xr = sat((nsr * r + (1 << 15)) >> 16, 16);
        xi = sat((nsi * r + (1 << 15)) >> 16, 16);
        if (s_noise == 0) sinr = 32767;
        else sinr = db(28291 + 4096 * (int64_t)(t - ts) + lg(gm) - lg(sm));
      }
      EqBeat b;
      b.data = (uint64_t)(xr & 0xffff) | ((uint64_t)(xi & 0xffff) << 16) |
               ((uint64_t)(sinr & 0xffff) << 32) | ((uint64_t)(-12 & 0xffff) << 48);
      b.user = (uint32_t)idx | ((uint32_t)res.ssb_index << 9) | ((uint32_t)res.hf << 12) |
               ((uint32_t)res.hf_known << 13) | ((uint32_t)(nid & 0x3ff) << 14) |
               ((uint32_t)(job.tag & 15) << 24);
      b.last = idx == 431;
      res.beats.push_back(b);
      idx++;
    }
  }

  // record
  auto cap = [](uint64_t v) { return (uint32_t)std::min<uint64_t>(v, 0xffffffffull); };
  res.record[0] = 0x04u | (8u << 8) | ((uint32_t)(job.tag & 15) << 12) | ((uint32_t)nid1 << 16) |
                  ((uint32_t)job.nid2 << 25) | ((uint32_t)res.ssb_index << 27) |
                  ((uint32_t)res.hf << 30) | ((uint32_t)res.hf_known << 31);
  res.record[1] = (uint32_t)(job.slot & 0xffff) | ((uint32_t)(job.ssb_first & 15) << 16) |
                  ((uint32_t)job.lmax8 << 20) | ((uint32_t)job.nid1v << 21) |
                  ((uint32_t)(common & 63) << 22);
  res.record[2] = cap(best >> 8);
  res.record[3] = cap(best_score >> 7);
  res.record[4] = cap(energy >> 9);
  uint32_t ssb_sinr;
  if (g_sum == 0) {
    ssb_sinr = 0x8000;
  } else if (s_noise == 0) {
    ssb_sinr = 0x7fff;
  } else {
    int tg = bitlen(g_sum) - 16;
    int64_t gm = shr((int64_t)g_sum, tg);
    ssb_sinr = (uint32_t)(db(4096 * (int64_t)(tg - ts - 1) + lg(gm) - lg(sm)) & 0xffff);
  }
  res.record[5] = ssb_sinr;
  res.record[6] = cap(s_noise >> 7);
  res.record[7] = cap(g_sum >> 7);
  return res;
}

}  // namespace fim
