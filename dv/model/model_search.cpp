#include <algorithm>
#include <cmath>
#include <complex>

#include "fi_model.h"
#include "fi_wave.h"

namespace fim {

namespace {

int64_t sat(int64_t v, int n) {
  int64_t hi = (int64_t(1) << (n - 1)) - 1;
  return clamp(v, -hi - 1, hi);
}

int64_t round_real(double v) { return (int64_t)std::floor(v + 0.5); }

}  // namespace

void Search::reset(int log2, int scs_code, uint32_t mix_word) {
  *this = Search();
  log2n = log2;
  scs = scs_code;
  mix = mix_word;
  stages = log2 - 8;
  for (int i = 0; i < 128; i++) {
    cos_t[i] = (int32_t)round_real(32767.0 * std::cos(2 * M_PI * (i + 0.5) / 512.0));
    sin_t[i] = (int32_t)round_real(32767.0 * std::sin(2 * M_PI * (i + 0.5) / 512.0));
  }
  // replicas: pss on bins -64..62 of a 256-point inverse transform, 2 over the rms, clamped
  for (int u = 0; u < 3; u++) {
    std::vector<int> d = fiw::pss(u);
    std::vector<std::complex<double>> x(256);
    double pw = 0;
    for (int n = 0; n < 256; n++) {
      std::complex<double> acc = 0;
      for (int k = -64; k <= 62; k++)
        acc += (double)d[k + 64] * std::polar(1.0, 2 * M_PI * k * n / 256.0);
      x[n] = acc;
      pw += std::norm(acc);
    }
    double scale = 2.0 / std::sqrt(pw / 256);
    for (int n = 0; n < 256; n++) {
      rep_re[u][n] = (int)clamp(round_real(x[n].real() * scale), -2, 2);
      rep_im[u][n] = (int)clamp(round_real(x[n].imag() * scale), -2, 2);
    }
  }
  // pair rotations and replica energies
  block = scs ? 16 : 8;
  pairs = 32 / block;
  for (int k = 0; k <= 4; k++)
    for (int p = 0; p < pairs; p++) {
      int m = block * p + block / 2;
      double t = k * 10000.0 * m / (256.0 * (scs ? 30000.0 : 15000.0));
      rot_c[k][p] = (int32_t)round_real(256 * std::cos(2 * M_PI * t));
      rot_s[k][p] = (int32_t)round_real(256 * std::sin(2 * M_PI * t));
    }
  for (int u = 0; u < 3; u++) {
    rep_energy[u] = 0;
    for (int sg = 0; sg < 4; sg++) {
      int64_t e = 0;
      for (int n = 64 * sg; n < 64 * sg + 64; n++)
        e += rep_re[u][n] * rep_re[u][n] + rep_im[u][n] * rep_im[u][n];
      rep_energy[u] = std::max(rep_energy[u], e);
    }
  }
  for (int st = 0; st < 4; st++) {
    hb_count[st] = 0;
    for (int a = 0; a < 4; a++)
      for (int i = 0; i < 11; i++) hb[st][a][i] = Cplx16();
  }
  for (int a = 0; a < 4; a++) hist[a].assign(256, Cplx16());
}

void Search::start(int window) {
  peaks.clear();
  metrics.clear();
  windows_left = window;
  active = true;
  first_e = decimated;
  done = false;
}

void Search::input(const Vector& v) {
  // mixer
  uint32_t u = phase >> 23;
  int q = (int)(u >> 7), i = (int)(u & 127);
  int32_t c, s;
  switch (q) {
    case 0:
      c = cos_t[i];
      s = sin_t[i];
      break;
    case 1:
      c = -sin_t[i];
      s = cos_t[i];
      break;
    case 2:
      c = -cos_t[i];
      s = -sin_t[i];
      break;
    default:
      c = sin_t[i];
      s = -cos_t[i];
      break;
  }
  phase += mix;
  Cplx16 y[4];
  for (int a = 0; a < 4; a++) {
    int64_t xr = v.s[a].re, xi = v.s[a].im;
    y[a].re = (int32_t)sat((xr * c + xi * s + (1 << 14)) >> 15, 16);
    y[a].im = (int32_t)sat((xi * c - xr * s + (1 << 14)) >> 15, 16);
  }

  // half-band cascade
  for (int st = 0; st < stages; st++) {
    for (int a = 0; a < 4; a++) {
      for (int k = 10; k > 0; k--) hb[st][a][k] = hb[st][a][k - 1];
      hb[st][a][0] = y[a];
    }
    bool odd = (hb_count[st] & 1) != 0;
    hb_count[st]++;
    if (!odd) return;
    for (int a = 0; a < 4; a++) {
      const Cplx16* x = hb[st][a];
      int64_t re = 3 * ((int64_t)x[0].re + x[10].re) - 25 * ((int64_t)x[2].re + x[8].re) +
                   150 * ((int64_t)x[4].re + x[6].re) + 256 * (int64_t)x[5].re + 256;
      int64_t im = 3 * ((int64_t)x[0].im + x[10].im) - 25 * ((int64_t)x[2].im + x[8].im) +
                   150 * ((int64_t)x[4].im + x[6].im) + 256 * (int64_t)x[5].im + 256;
      y[a].re = (int32_t)sat(re >> 9, 16);
      y[a].im = (int32_t)sat(im >> 9, 16);
    }
  }

  // cut to eight bits and correlate
  int k = 8 - stages / 2;
  for (int a = 0; a < 4; a++) {
    hist[a].erase(hist[a].begin());
    Cplx16 r;
    r.re = (int32_t)sat((y[a].re + (1 << (k - 1))) >> k, 8);
    r.im = (int32_t)sat((y[a].im + (1 << (k - 1))) >> k, 8);
    hist[a].push_back(r);
  }
  decimated++;
  if (!active) return;
  correlate(v.index);
}

void Search::correlate(uint32_t index) {
  int64_t energy = 0;
  for (int a = 0; a < 4; a++)
    for (int n = 0; n < 256; n++)
      energy += (int64_t)hist[a][n].re * hist[a][n].re + (int64_t)hist[a][n].im * hist[a][n].im;
  int nblocks = 64 / block;
  uint32_t best_metric = 0;
  int best_u = 0, best_h = 0;
  for (int u = 0; u < 3; u++) {
    // partial sums of every block
    int64_t pr[4][4][8], pi[4][4][8];
    for (int a = 0; a < 4; a++)
      for (int sg = 0; sg < 4; sg++)
        for (int b = 0; b < nblocks; b++) {
          int64_t sr = 0, si = 0;
          for (int i = 0; i < block; i++) {
            int n = 64 * sg + block * b + i;
            int64_t qr = rep_re[u][n], qi = rep_im[u][n];
            int64_t rr = hist[a][n].re, ri = hist[a][n].im;
            sr += qr * rr + qi * ri;
            si += qr * ri - qi * rr;
          }
          pr[a][sg][b] = sr;
          pi[a][sg][b] = si;
        }

    // hypotheses from the mirrored pairs
    uint64_t num_best = 0;
    int h_best = 0;
    for (int h = 0; h < 9; h++) {
      int k = std::abs(h - 4);
      uint64_t num = 0;
      for (int a = 0; a < 4; a++)
        for (int sg = 0; sg < 4; sg++) {
          int64_t ar = 0, ai = 0;
          for (int p = 0; p < pairs; p++) {
            int bl = pairs - 1 - p, bh = pairs + p;
            int64_t sr = (pr[a][sg][bl] + pr[a][sg][bh] + 4) >> 3;
            int64_t si = (pi[a][sg][bl] + pi[a][sg][bh] + 4) >> 3;
            int64_t dr = (pr[a][sg][bl] - pr[a][sg][bh] + 4) >> 3;
            int64_t di = (pi[a][sg][bl] - pi[a][sg][bh] + 4) >> 3;
            int64_t c = rot_c[k][p], z = rot_s[k][p];
            if (h == 4) {
              ar += 256 * sr;
              ai += 256 * si;
            } else if (h > 4) {
              ar += c * sr - z * di;
              ai += c * si + z * dr;
            } else {
              ar += c * sr + z * di;
              ai += c * si - z * dr;
            }
          }
          int64_t qr = sat((ar + (1 << 8)) >> 9, 12), qi = sat((ai + (1 << 8)) >> 9, 12);
          num += (uint64_t)(qr * qr + qi * qi);
        }
      if (h == 0 || num > num_best) {
        num_best = num;
        h_best = h;
      }
    }

    // metric against the replica energy of this N_ID2
    uint32_t metric;
    uint64_t scale = (uint64_t)energy * (uint64_t)rep_energy[u];
    if (energy == 0) metric = 0;
    else if (256 * num_best >= scale) metric = 65535;
    else metric = (uint32_t)((num_best << 24) / scale);
    if (u == 0 || metric > best_metric) {
      best_metric = metric;
      best_u = u;
      best_h = h_best;
    }
  }
  int r = 1 << stages;
  Window w;
  w.metric = best_metric;
  w.nid2 = best_u;
  w.hyp = best_h;
  w.index = index - (uint32_t)(255 * r) - (uint32_t)(5 * (r - 1));
  metrics.push_back(w);
  if (--windows_left == 0) finish();
}

void Search::finish() {
  active = false;
  done = true;
  int n = (int)metrics.size();
  for (int e = 0; e < n; e++) {
    bool peak = true;
    for (int d = 1; d <= 4 && peak; d++) {
      if (e - d >= 0 && metrics[e].metric <= metrics[e - d].metric) peak = false;
      if (e + d < n && metrics[e].metric < metrics[e + d].metric) peak = false;
    }
    if (!peak) continue;
    size_t pos = 0;
    while (pos < peaks.size() && peaks[pos].metric >= metrics[e].metric) pos++;
    peaks.insert(peaks.begin() + pos, metrics[e]);
    if (peaks.size() > 8) peaks.pop_back();
  }
}

uint64_t Search::peak_word(int rank) const {
  if (rank >= (int)peaks.size()) return 0;
  const Window& w = peaks[rank];
  return (uint64_t)w.index | ((uint64_t)w.nid2 << 32) | ((uint64_t)w.hyp << 34) |
         ((uint64_t)1 << 38) | ((uint64_t)w.metric << 48);
}

}  // namespace fim
