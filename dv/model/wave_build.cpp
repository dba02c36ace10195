#include <algorithm>
#include <cmath>

#include "fi_wave.h"

namespace fiw {

void fft(std::vector<cd>& x, bool inverse) {
  int n = (int)x.size();
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(x[i], x[j]);
  }
  for (int len = 2; len <= n; len <<= 1) {
    double ang = 2 * M_PI / len * (inverse ? 1 : -1);
    for (int i = 0; i < n; i += len) {
      for (int k = 0; k < len / 2; k++) {
        cd w = std::polar(1.0, ang * k);
        cd u = x[i + k];
        cd v = x[i + k + len / 2] * w;
        x[i + k] = u + v;
        x[i + k + len / 2] = u - v;
      }
    }
  }
}

std::vector<cd>& Wave::sym_grid(int port, int slot, int sym) {
  return grid[port][(slot - slot0) * 14 + sym];
}

static int floor_div(int a, int b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

void Wave::map_ssb(const SsbBurst& b) {
  if (b.slot < slot0 || b.slot >= slot0 + nslots) return;
  int n_id = 3 * b.n_id1 + b.n_id2;
  int v = n_id % 4;
  Rng rng(b.seed);
  std::vector<int> p = pss(b.n_id2);
  std::vector<int> s = sss(b.n_id1, b.n_id2);
  std::vector<cd> dmrs = pbch_dmrs(n_id, b.i_ssb, b.n_hf, b.l_max);
  int m = 0;
  auto put = [&](int sym, int k, cd val) {
    int a = b.sc0 + k;
    if (a >= 0 && a < num.nsc()) sym_grid(0, b.slot, b.first_sym + sym)[a] = val;
  };
  for (int n = 0; n < 127; n++) {
    put(0, 56 + n, cd(p[n], 0));
    put(2, 56 + n, cd(s[n], 0));
  }
  for (int sym = 1; sym <= 3; sym++) {
    for (int k = 0; k < 240; k++) {
      if (sym == 2 && k >= 48 && k < 192) continue;
      if (k % 4 == v) {
        put(sym, k, dmrs[m++]);
      } else {
        put(sym, k, qam(rng.bits(2), 2));
      }
    }
  }
}

void Wave::map_occ(const Occasion& o) {
  if (o.slot < slot0 || o.slot >= slot0 + nslots) return;
  Rng rng(o.seed);
  const RsPattern& pt = o.pat;
  int period = pt.spacing;
  int lo = 12 * o.prb_start;
  int hi = std::min(12 * (o.prb_start + o.prb_count), num.nsc());

  // rs symbols and their position in a pair
  int rs_of[14];
  int lprime[14];
  for (int l = 0; l < 14; l++) rs_of[l] = -1;
  for (int l = 0; l < 14; l++) {
    if (!((o.rs_mask >> l) & 1)) continue;
    rs_of[l] = l;
    lprime[l] = 0;
    if (pt.dbl && l + 1 < 14) {
      rs_of[l + 1] = l;
      lprime[l + 1] = 1;
    }
  }

  // group of a subcarrier, ordinal of its pilot
  auto group_of = [&](int a, int& ord) {
    int rel = a - 12 * o.ref_prb;
    for (int g = 0; g < pt.ngroup; g++) {
      int d = rel - (pt.offset + g * pt.gstep);
      int q = floor_div(d, period);
      int r = d - q * period;
      if (r == 0 || (pt.pair && r == 1)) {
        ord = pt.pair ? 2 * q + r : q;
        return g;
      }
    }
    return -1;
  };

  for (int l = 0; l < 14; l++) {
    bool is_rs = rs_of[l] >= 0;
    bool is_data = (o.data_mask >> l) & 1;
    if (!is_rs && !is_data) continue;
    std::vector<cd> seq[3];
    int first_ord = 0;
    if (is_rs) {
      int ord;
      first_ord = 1 << 30;
      for (int a = lo; a < hi; a++)
        if (group_of(a, ord) >= 0) first_ord = std::min(first_ord, ord);
      int count = 0;
      for (int a = lo; a < hi; a++)
        if (group_of(a, ord) >= 0) count = std::max(count, ord - first_ord + 1);
      for (int g = 0; g < pt.ngroup; g++) seq[g] = qpsk_seq(o.cinit[l][g], first_ord, count);
    }
    for (int a = lo; a < hi; a++) {
      int ord = 0;
      int g = group_of(a, ord);
      bool used = false;
      for (int y = 0; y < o.rank; y++) used |= is_rs && g >= 0 && o.layer[y].group == g;
      if (used) {
        for (int y = 0; y < o.rank; y++) {
          const LayerPort& lp = o.layer[y];
          if (lp.group != g) continue;
          double wf = (pt.fcc && lp.fcc && (ord & 1)) ? -1 : 1;
          double wt = (lp.tcc && lprime[l]) ? -1 : 1;
          sym_grid(y, o.slot, l)[a] = o.dmrs_amp * wf * wt * seq[g][ord - first_ord];
        }
        continue;
      }
      if (!is_data) continue;
      if (is_rs && g >= 0 && ((o.nodata_mask >> g) & 1)) continue;
      for (int y = 0; y < o.rank; y++) sym_grid(y, o.slot, l)[a] = qam(rng.bits(o.qm), o.qm);
    }
  }
}

std::vector<cd> Wave::modulate(int port) {
  int n = num.fft();
  int total = chan.lead + nslots * num.slot_len() + 64;
  std::vector<cd> out(total);
  std::vector<cd> x(n);
  double norm = 1.0 / std::sqrt((double)n);
  for (int s = 0; s < nslots; s++) {
    for (int l = 0; l < 14; l++) {
      std::vector<cd>& g = grid[port][s * 14 + l];
      std::fill(x.begin(), x.end(), cd(0, 0));
      for (int a = 0; a < num.nsc(); a++) {
        int k = a - 6 * num.n_prb;
        x[(k + n) % n] = g[a];
      }
      fft(x, true);
      int start = chan.lead + s * num.slot_len() + num.sym_start(l);
      int cp = num.cp(l);
      uint32_t phase = (uint32_t)(chan.carrier_step * (uint32_t)(start + cp));
      cd rot = std::polar(1.0, -2 * M_PI * (phase / 4294967296.0));
      for (int i = 0; i < n + cp; i++) out[start + i] = x[(i - cp + n) % n] * norm * rot;
    }
  }
  return out;
}

// windowed sinc, 16 taps each side
static cd interp(const std::vector<cd>& x, double t) {
  int i0 = (int)std::floor(t);
  double f = t - i0;
  if (f == 0.0) return (i0 >= 0 && i0 < (int)x.size()) ? x[i0] : cd(0, 0);
  cd acc(0, 0);
  const int half = 16;
  for (int k = -half + 1; k <= half; k++) {
    int i = i0 + k;
    if (i < 0 || i >= (int)x.size()) continue;
    double d = k - f;
    double s = std::sin(M_PI * d) / (M_PI * d);
    double w = 0.42 + 0.5 * std::cos(M_PI * d / half) + 0.08 * std::cos(2 * M_PI * d / half);
    acc += x[i] * s * w;
  }
  return acc;
}

void Wave::apply_channel(std::vector<cd> tx[4], std::vector<cd> rx[4]) {
  Rng rng(chan.seed);
  int total = (int)tx[0].size();
  double fs = num.fs();

  // taps
  int ntap = 1;
  std::vector<double> pw(1, 1.0);
  if (chan.fading == 2 && chan.delay_spread > 0) {
    double ts = chan.delay_spread * fs;
    ntap = std::min(64, (int)std::ceil(5 * ts) + 1);
    pw.assign(ntap, 0);
    double sum = 0;
    for (int i = 0; i < ntap; i++) sum += pw[i] = std::exp(-i / ts);
    for (int i = 0; i < ntap; i++) pw[i] /= sum;
  }

  // sum of sinusoids per tap and link
  const int nsin = 16;
  struct Ray {
    double f, ph;
  };
  std::vector<Ray> rays((size_t)4 * 4 * ntap * nsin);
  cd fixed[4][4];
  for (int r = 0; r < 4; r++)
    for (int p = 0; p < 4; p++) {
      if (chan.fading == 0)
        fixed[r][p] = std::polar(1.0, -2 * M_PI * r * p / 4.0);
      else
        fixed[r][p] = cd(rng.gauss(), rng.gauss()) / std::sqrt(2.0);
      for (int i = 0; i < ntap; i++)
        for (int m = 0; m < nsin; m++) {
          Ray& y = rays[((r * 4 + p) * ntap + i) * nsin + m];
          y.f = chan.doppler * std::cos(2 * M_PI * rng.uniform());
          y.ph = 2 * M_PI * rng.uniform();
        }
    }
  auto gain = [&](int r, int p, int i, double t) {
    if (chan.fading != 2) return fixed[r][p];
    cd h(0, 0);
    for (int m = 0; m < nsin; m++) {
      const Ray& y = rays[((r * 4 + p) * ntap + i) * nsin + m];
      h += std::polar(1.0, 2 * M_PI * y.f * t + y.ph);
    }
    return h * std::sqrt(pw[i] / nsin);
  };

  // channel output at the transmitter's sample times
  const int block = 32;
  std::vector<cd> chout(total);
  for (int r = 0; r < chan.rx; r++) {
    std::fill(chout.begin(), chout.end(), cd(0, 0));
    for (int p = 0; p < chan.tx; p++) {
      double col = (p == chan.null_col) ? 1e-3 : 1.0;
      for (int i = 0; i < ntap; i++) {
        cd g0 = gain(r, p, i, 0);
        for (int b = 0; b < total; b += block) {
          cd g1 = gain(r, p, i, (b + block) / fs);
          for (int n = b; n < std::min(total, b + block); n++) {
            cd g = g0 + (g1 - g0) * ((n - b) / (double)block);
            int m = n - i;
            if (m >= 0) chout[n] += g * col * tx[p][m];
          }
          g0 = g1;
        }
      }
    }

    // receiver sampling: delay, clock offset, frequency offset
    rx[r].assign(total, cd(0, 0));
    for (int n = 0; n < total; n++) {
      bool stepped = chan.step_at >= 0 && n >= chan.step_at;
      double t = n * (1.0 + chan.sco_ppm * 1e-6) - chan.delay - (stepped ? chan.step_delay : 0.0);
      cd v = interp(chout, t);
      double ph = chan.cfo_hz * n * (1.0 + chan.sco_ppm * 1e-6) / fs;
      if (stepped) ph += chan.step_cfo_hz * (n - chan.step_at) * (1.0 + chan.sco_ppm * 1e-6) / fs;
      rx[r][n] = v * std::polar(1.0, 2 * M_PI * (ph - std::floor(ph)));
    }
  }
}

void Wave::build() {
  int nsym = nslots * 14;
  for (int p = 0; p < 4; p++) grid[p].assign(nsym, std::vector<cd>(num.nsc(), cd(0, 0)));
  for (const SsbBurst& b : ssb) map_ssb(b);
  for (const Occasion& o : occ) map_occ(o);

  std::vector<cd> rx[4];
  for (int p = 0; p < 4; p++) txsig[p] = modulate(p);
  apply_channel(txsig, rx);

  // reference energy of an occupied RE
  double esum = 0;
  long count = 0;
  for (int s = 0; s < nsym; s++)
    for (int a = 0; a < num.nsc(); a++) {
      double e = 0;
      for (int p = 0; p < chan.tx; p++) e += std::norm(grid[p][s][a]);
      if (e > 0) {
        esum += e;
        count++;
      }
    }
  double ere = count ? esum / count : 1.0;
  double sigma = std::sqrt(ere / std::pow(10.0, chan.snr_db / 10.0) / 2.0);

  Rng rng(chan.seed ^ 0x5bd1e995ull);
  double ptot = 0;
  long nact = 0;
  int total = (int)rx[0].size();
  for (int r = 0; r < 4; r++) {
    ideal[r] = rx[r];
    if (r >= chan.rx) {
      rx[r].assign(total, cd(0, 0));
      continue;
    }
    for (int n = 0; n < total; n++) {
      rx[r][n] += cd(rng.gauss(), rng.gauss()) * sigma;
      if (n >= chan.lead && n < chan.lead + nslots * num.slot_len()) {
        ptot += std::norm(rx[r][n]);
        nact++;
      }
    }
  }
  double prms = nact ? std::sqrt(ptot / nact) : 1.0;
  if (prms <= 0) prms = 1.0;
  scale = 32768.0 * std::pow(10.0, -chan.level_db / 20.0) / prms;

  nclip = 0;
  double burst = std::pow(10.0, chan.clip_gain_db / 20.0);
  auto q16 = [&](double v) {
    double r = std::floor(v + 0.5);
    if (r > 32767) {
      nclip++;
      return 32767;
    }
    if (r < -32768) {
      nclip++;
      return -32768;
    }
    return (int)r;
  };
  for (int r = 0; r < 4; r++) {
    samples[r].assign(total, 0);
    for (int n = 0; n < total; n++) {
      double g = scale;
      if (chan.clip_start >= 0 && n >= chan.clip_start && n < chan.clip_start + chan.clip_len)
        g *= burst;
      cd v = rx[r][n] * g;
      for (const auto& f : chan.full_scale)
        if (n >= f.first && n < f.first + f.second) v = cd(65536.0, v.imag());
      int i = q16(v.real());
      int q = q16(v.imag());
      samples[r][n] = (int32_t)(((uint32_t)(q & 0xffff) << 16) | (uint32_t)(i & 0xffff));
    }
  }
}

}  // namespace fiw
