#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "fi_model.h"
#include "fi_wave.h"

namespace fim {

static int64_t rnd(int64_t x, int s) { return s <= 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; }
static int32_t sat16(int64_t v) { return (int32_t)clamp(v, -32768, 32767); }
static int sat6(int v) { return (int)clamp(v, -32, 31); }
static int bitlen(uint64_t v) {
  int n = 0;
  while (v) {
    n++;
    v >>= 1;
  }
  return n;
}

void Job::decode(const uint32_t w[24]) {
  type = w[0] & 7;
  slot = (w[0] >> 16) & 0xffff;
  rs_mask = w[1] & 0x3fff;
  data_mask = (w[1] >> 16) & 0x3fff;
  ssb_first = w[1] & 15;
  pat = w[2] & 1;
  spacing = (w[2] >> 1) & 7;
  offset = (w[2] >> 4) & 7;
  gstep = (w[2] >> 7) & 3;
  ngroup = (w[2] >> 9) & 3;
  dbl = (w[2] >> 11) & 1;
  fcc = (w[2] >> 12) & 1;
  nodata = (w[2] >> 13) & 7;
  kssb = w[2] & 0xfff;
  nid2 = (w[2] >> 12) & 3;
  lmax8 = (w[2] >> 14) & 1;
  nid1v = (w[2] >> 15) & 1;
  nid1 = (w[2] >> 16) & 0x1ff;
  rank = w[3] & 7;
  for (int l = 0; l < 4; l++) lmap[l] = (w[3] >> (8 + 4 * l)) & 15;
  prb_start = w[4] & 0x1ff;
  prb_count = (w[4] >> 9) & 0x1ff;
  bundle = (w[4] >> 18) & 7;
  pscale = w[5] & 0xff;
  refoff = sext(w[5] >> 16, 13);
  eqmode = w[6] & 3;
  perre = (w[6] >> 2) & 1;
  kernel = (w[6] >> 4) & 7;
  tmode = (w[6] >> 8) & 3;
  tset = (w[6] >> 10) & 1;
  extrap = (w[6] >> 11) & 1;
  for (int i = 0; i < 4; i++)
    for (int g = 0; g < 3; g++) cinit[i][g] = w[8 + 3 * i + g] & 0x7fffffff;
}

int Job::estimates() const {
  int n = 0;
  for (int l = 0; l < 14;) {
    if ((rs_mask >> l) & 1) {
      n++;
      l += dbl ? 2 : 1;
    } else {
      l++;
    }
  }
  return n;
}

int Job::rs_symbol(int i) const {
  int n = 0;
  for (int l = 0; l < 14;) {
    if ((rs_mask >> l) & 1) {
      if (n == i) return l;
      n++;
      l += dbl ? 2 : 1;
    } else {
      l++;
    }
  }
  return -1;
}

void Chest::reset() { *this = Chest(); }

void Chest::coef(int addr, uint32_t data) {
  int s = (addr >> 8) & 1;
  int local = addr & 255;
  if (local < 96) {
    loaded[s][local / 4][local % 4] = (int16_t)(data & 0xffff);
  } else if (local >= 128 && local < 137) {
    loaded_bias[s][local - 128] = (uint16_t)(data & 0xffff);
  }
}

void Chest::tcoef(int addr, uint32_t data) {
  int set = (addr >> 6) & 1;
  int l = (addr >> 2) & 15;
  int pos = addr & 3;
  if (l < 14 && addr < 128) wiener[set][l][pos] = (uint16_t)(data & 0xffff);
}

// kernel taps in Q2.14 for a position x24 (24ths of a unit), kind 0 linear, 1 second order,
// 2 cubic, 3 parabolic
static int kernel_taps(int kind, int x24, int32_t c[4]) {
  double x = x24 / 24.0;
  double v[4] = {0, 0, 0, 0};
  int n;
  switch (kind) {
    case 0:
      v[0] = 1 - x;
      v[1] = x;
      n = 2;
      break;
    case 1:
      v[0] = (x - 1) * (x - 2) / 2;
      v[1] = -x * (x - 2);
      v[2] = x * (x - 1) / 2;
      n = 3;
      break;
    case 2:
      v[0] = -x * x * x / 6 + x * x / 2 - x / 3;
      v[1] = x * x * x / 2 - x * x - x / 2 + 1;
      v[2] = -x * x * x / 2 + x * x / 2 + x;
      v[3] = x * x * x / 6 - x / 6;
      n = 4;
      break;
    default: {
      double a = 0.5;
      v[0] = a * x * x - a * x;
      v[1] = -a * x * x + (a - 1) * x + 1;
      v[2] = -a * x * x + (a + 1) * x;
      v[3] = a * x * x - a * x;
      n = 4;
      break;
    }
  }
  for (int t = 0; t < 4; t++) c[t] = sat16((int64_t)std::floor(v[t] * 16384.0 + 0.5));
  return n;
}

int Chest::bias_scale(int kernel, int cls, int ng, int l) const {
  double rho = (double)ng / l;
  double f;
  if (cls == 0) {
    f = 1 - rho;
  } else if (kernel >= 4) {
    int r = ng * 4 / l - 1;
    return loaded_bias[kernel - 4][3 * (cls - 1) + r];
  } else {
    // the two pilot positions of an interior unit, before and after it
    static const int before[4] = {0, 18, 21, 22};
    static const int after[4] = {0, 6, 3, 2};
    f = 0;
    for (int side = 0; side < 2; side++) {
      int x24 = side == 0 ? before[cls] : after[cls];
      int32_t c[4];
      int n = kernel_taps(kernel, x24, c);
      int own;
      if (n == 4) own = side == 0 ? 2 : 1;
      else own = side == 0 ? 1 : 0;
      double sum2 = 0;
      for (int t = 0; t < n; t++) sum2 += (c[t] / 16384.0) * (c[t] / 16384.0);
      f += 1 - 2 * rho * (c[own] / 16384.0) + rho * sum2;
    }
    f /= 2;
  }
  double a = std::floor(16384.0 / std::sqrt(f) + 0.5);
  return (int)std::min(65535.0, a);
}

static void phasor(int32_t sigma, int i, int32_t& cs, int32_t& sn) {
  static int32_t table[257];
  static bool ready = false;
  if (!ready) {
    for (int k = 0; k <= 256; k++)
      table[k] = (int32_t)std::floor(16384.0 * std::sin(2 * M_PI * k / 1024.0) + 0.5);
    ready = true;
  }
  uint32_t phi = (uint32_t)((int64_t)sigma * i) & 0xfffff;
  int t = (int)(phi >> 10);
  int q = t / 256;
  int k = t % 256;
  switch (q) {
    case 0:
      cs = table[256 - k];
      sn = table[k];
      break;
    case 1:
      cs = -table[k];
      sn = table[256 - k];
      break;
    case 2:
      cs = -table[256 - k];
      sn = -table[k];
      break;
    default:
      cs = table[k];
      sn = -table[256 - k];
      break;
  }
}

namespace {

using C64s = Chest::Kept;

struct Vec {
  int angle = 0;  // signed turns x 2^-16
  int64_t mag = 0;
  int n = 0;
};

// 48-bit sum through the shared vectoring cordic, zero for a zero sum
Vec vectorize(const C64s& c) {
  Vec v;
  if (c.re == 0 && c.im == 0) return v;
  v.n = std::max(0, bitlen((uint64_t)std::max(std::llabs(c.re), std::llabs(c.im))) - 16);
  uint32_t mag, ang;
  cordic_vector(c.re >> v.n, c.im >> v.n, 18, 16, 16, mag, ang);
  v.angle = sext(ang, 16);
  v.mag = mag;
  return v;
}

uint64_t isqrt(uint64_t x) {
  uint64_t r = (uint64_t)std::sqrt((double)x);
  while (r * r > x) r--;
  while ((r + 1) * (r + 1) <= x) r++;
  return r;
}

struct Group {
  int lf = 1;
  int span = 2;    // unit span D
  int origin = 0;  // o_g in half subcarriers
  int cls = 0;
  int npil = 0;    // pilots of the group per PRB
  int layers = 0;
  std::vector<int> layer_list;
};

struct Sums {
  int64_t s[16] = {};
  int64_t n = 0;
  void add(const Sums& o) {
    for (int i = 0; i < 16; i++) s[i] += o.s[i];
    n += o.n;
  }
};

void accumulate(Sums& acc, const int32_t xr[4], const int32_t xi[4], int64_t scale) {
  int64_t r[4], m[4];
  for (int a = 0; a < 4; a++) {
    r[a] = sat16(rnd(xr[a] * scale, 14));
    m[a] = sat16(rnd(xi[a] * scale, 14));
  }
  for (int a = 0; a < 4; a++) acc.s[a] += r[a] * r[a] + m[a] * m[a];
  static const int pi[6] = {0, 0, 0, 1, 1, 2};
  static const int pj[6] = {1, 2, 3, 2, 3, 3};
  for (int k = 0; k < 6; k++) {
    int i = pi[k], j = pj[k];
    acc.s[4 + 2 * k] += r[i] * r[j] + m[i] * m[j];
    acc.s[5 + 2 * k] += m[i] * r[j] - r[i] * m[j];
  }
  acc.n++;
}

CovRec cov_record(const Sums& in, int e, int pscale) {
  CovRec rec;
  if (in.n == 0) return rec;
  int64_t maxd = 0;
  for (int a = 0; a < 4; a++) maxd = std::max(maxd, in.s[a]);
  int q1 = std::max(0, bitlen((uint64_t)maxd) - 15);
  int64_t s2[16];
  for (int i = 0; i < 16; i++) s2[i] = sat16(rnd(in.s[i], q1));
  int k = bitlen((uint64_t)in.n) - 1;
  int64_t j = (k <= 8 ? (in.n << (8 - k)) : (in.n >> (k - 8))) - 256;
  int64_t rt = (int64_t)std::floor(8388608.0 / (256.0 + j) + 0.5);
  int64_t f = rnd((int64_t)pscale * pscale * rt, 15);
  int64_t y[16];
  int64_t maxy = 0;
  for (int i = 0; i < 16; i++) y[i] = s2[i] * f;
  for (int a = 0; a < 4; a++) maxy = std::max(maxy, y[a]);
  int q2 = std::max(0, bitlen((uint64_t)maxy) - 15);
  int64_t trace = 0;
  for (int i = 0; i < 16; i++) {
    rec.field[i] = sat16(rnd(y[i], q2));
    if (i < 4) trace += rec.field[i];
  }
  rec.exp = sat6(2 * e - 8 - k + q1 + q2);
  rec.nv = (uint32_t)rnd(trace, 2);
  return rec;
}

}  // namespace

Entry Chest::estimate(const Job& job, int rs_index, const Page& p0, const Page* p1) {
  Entry ent;
  int nsym = p1 ? 2 : 1;
  const Page* pg[2] = {&p0, p1};
  int S = job.spacing;
  int lt = job.dbl ? 2 : 1;
  int nsc = 12 * job.prb_count;
  ent.sym = job.rs_symbol(rs_index);
  ent.prb_start = job.prb_start;
  ent.nsc = nsc;

  // common exponent, and the estimate gain of the fft size
  int e = -1000;
  for (int s = 0; s < nsym; s++)
    for (int a = 0; a < 4; a++) e = std::max(e, pg[s]->exp[a]);
  int gain = std::max(0, p0.log2 / 2 - 3);
  int eh = sat6(e - gain);
  for (int l = 0; l < 4; l++) ent.exp[l] = sat6(eh + 2);

  // groups and their units
  Group grp[3];
  for (int g = 0; g < job.ngroup && g < 3; g++) {
    Group& G = grp[g];
    int pg0 = job.offset + g * job.gstep;
    if (!job.pat && !job.fcc) {
      G.lf = 1;
      G.span = S;
      G.origin = 2 * pg0;
      G.cls = 0;
    } else if (!job.pat) {
      G.lf = 2;
      G.span = 2 * S;
      G.origin = 2 * pg0 + S;
      G.cls = 1;
    } else {
      G.lf = 2;
      G.span = S;
      G.origin = 2 * pg0 + 1;
      G.cls = S / 2;
    }
    G.npil = job.pat ? 24 / S : 12 / S;
  }
  for (int l = 0; l < job.rank; l++) {
    int g = job.lmap[l] & 3;
    if (g < 3) {
      grp[g].layers++;
      grp[g].layer_list.push_back(l);
    }
  }
  int L[3];
  for (int g = 0; g < 3; g++) L[g] = grp[g].lf * lt;

  // pilot position of every relative subcarrier
  std::vector<int> gof(nsc, -1), nth(nsc, 0);
  int count[3] = {0, 0, 0};
  for (int i = 0; i < nsc; i++) {
    int ph = i % S;
    for (int g = 0; g < job.ngroup && g < 3; g++) {
      int pgp = job.offset + g * job.gstep;
      if (ph == pgp || (job.pat && ph == pgp + 1)) {
        gof[i] = g;
        nth[i] = count[g]++;
        break;
      }
    }
  }

  // pilot bits per symbol and group from the reference point, each rs symbol with its own
  // c_init (both symbols of a pair are counted)
  std::vector<uint8_t> bits[2][3];
  for (int s = 0; s < nsym; s++)
    for (int g = 0; g < job.ngroup && g < 3; g++) {
      uint32_t m0 = (uint32_t)(((int64_t)(job.prb_start - job.refoff) * grp[g].npil) & 0xffff);
      int sym_index = job.dbl ? 2 * rs_index + s : rs_index;
      uint32_t ci = sym_index < 4 ? job.cinit[sym_index][g] : 0;
      bits[s][g] = fiw::gold(ci, 2 * std::max(count[g], 1), 2 * (int)m0);
    }

  // slope for this symbol
  int t_new = sext((uint32_t)p0.tref, 10);
  int32_t sig = 0;
  if (have_slope) sig = sext((uint32_t)(sigma - (t_new - tref) * 1024), 20);

  int64_t kscale = job.pscale ? std::min<int64_t>(
                                    65535, (int64_t)std::floor(1048576.0 / (std::sqrt(2.0) * job.pscale) + 0.5))
                              : 65535;

  // scaled ls products, before and after derotation
  std::vector<int32_t> vr[2][4], vi[2][4], dr[2][4], di[2][4];
  for (int s = 0; s < nsym; s++)
    for (int a = 0; a < 4; a++) {
      vr[s][a].assign(nsc, 0);
      vi[s][a].assign(nsc, 0);
      dr[s][a].assign(nsc, 0);
      di[s][a].assign(nsc, 0);
    }
  for (int i = 0; i < nsc; i++) {
    int g = gof[i];
    if (g < 0) continue;
    int n = nth[i];
    int32_t cs, sn;
    phasor(sig, i, cs, sn);
    for (int s = 0; s < nsym; s++) {
      int sr = 1 - 2 * bits[s][g][2 * n];
      int si = 1 - 2 * bits[s][g][2 * n + 1];
      for (int a = 0; a < 4; a++) {
        int d = std::min(e - pg[s]->exp[a], 17);
        const Cplx16& y = pg[s]->word[a][12 * job.prb_start + i];
        int64_t ur = rnd(y.re, d), ui = rnd(y.im, d);
        int64_t zr = ur * sr + ui * si;
        int64_t zi = ui * sr - ur * si;
        int32_t r = sat16(rnd(zr * kscale, 16 - gain));
        int32_t m = sat16(rnd(zi * kscale, 16 - gain));
        vr[s][a][i] = r;
        vi[s][a][i] = m;
        dr[s][a][i] = sat16(rnd((int64_t)r * cs - (int64_t)m * sn, 14));
        di[s][a][i] = sat16(rnd((int64_t)r * sn + (int64_t)m * cs, 14));
      }
    }
  }

  // sign of layer l for pilot n (kprime) and symbol s
  auto sign = [&](int l, int kprime, int s) {
    int f = (job.lmap[l] >> 2) & 1;
    int t = (job.lmap[l] >> 3) & 1;
    int neg = (f & kprime) ^ (s ? t : 0);
    return neg ? -1 : 1;
  };

  // despread unit estimates per layer, indexed by unit from the range start
  std::vector<int32_t> hr[4][4], hi[4][4];
  int nunits[3] = {0, 0, 0};
  for (int g = 0; g < job.ngroup && g < 3; g++) nunits[g] = count[g] / grp[g].lf;
  for (int l = 0; l < job.rank; l++) {
    int g = job.lmap[l] & 3;
    for (int a = 0; a < 4; a++) {
      hr[l][a].assign(nunits[g], 0);
      hi[l][a].assign(nunits[g], 0);
    }
    std::vector<int64_t> ar(nunits[g] * 4, 0), ai(nunits[g] * 4, 0);
    for (int i = 0; i < nsc; i++) {
      if (gof[i] != g) continue;
      int n = nth[i];
      int unit = n / grp[g].lf;
      int kprime = grp[g].lf == 2 ? n % 2 : 0;
      for (int s = 0; s < nsym; s++) {
        int sg = sign(l, kprime, s);
        for (int a = 0; a < 4; a++) {
          ar[unit * 4 + a] += sg * dr[s][a][i];
          ai[unit * 4 + a] += sg * di[s][a][i];
        }
      }
    }
    int lg = L[g] == 4 ? 2 : L[g] == 2 ? 1 : 0;
    for (int u = 0; u < nunits[g]; u++)
      for (int a = 0; a < 4; a++) {
        hr[l][a][u] = sat16(rnd(ar[u * 4 + a], lg));
        hi[l][a][u] = sat16(rnd(ai[u * 4 + a], lg));
      }
  }

  // segments
  std::vector<int> seg_first, seg_len;
  for (int p = job.prb_start; p < job.prb_start + job.prb_count; p++) {
    bool cut = p == job.prb_start || (job.bundle > 0 && p % (1 << job.bundle) == 0);
    if (cut) {
      seg_first.push_back(p);
      seg_len.push_back(0);
    }
    seg_len.back()++;
  }
  int nseg = (int)seg_first.size();
  ent.bundle.assign(nsc, 0);
  for (int i = 0; i < nsc; i++) {
    int p = job.prb_start + i / 12;
    int b = 0;
    while (b + 1 < nseg && seg_first[b + 1] <= p) b++;
    ent.bundle[i] = b;
  }

  // frequency filter
  for (int k = 0; k < 16; k++) ent.row[k].assign(nsc, Cplx16());
  for (int l = 0; l < job.rank; l++) {
    int g = job.lmap[l] & 3;
    const Group& G = grp[g];
    int units_prb = 12 / G.span;
    for (int i = 0; i < nsc; i++) {
      int coord = 2 * i - G.origin;
      int m = (int)std::floor((double)coord / (2 * G.span));
      int t = coord - 2 * G.span * m;
      int mu24 = t * 12 / G.span;
      int b = ent.bundle[i];
      int u0 = units_prb * (seg_first[b] - job.prb_start);
      int n = units_prb * seg_len[b];
      int mloc = m - u0;
      int f = 0, x24 = 0, kind = -1;
      int32_t c[4] = {16384, 0, 0, 0};
      int ntap = 1;
      bool four = job.kernel >= 2;
      if (n == 1) {
        f = 0;
        ntap = 1;
        c[0] = 16384;
      } else if (mloc < 0 || mloc >= n - 1) {
        kind = 0;
        f = std::min(std::max(mloc, 0), n - 2);
        x24 = 24 * (mloc - f) + mu24;
      } else if (job.kernel == 0 || n == 2) {
        kind = 0;
        f = mloc;
        x24 = mu24;
      } else if (job.kernel == 1) {
        kind = 1;
        f = std::min(mloc, n - 3);
        x24 = 24 * (mloc - f) + mu24;
      } else if (four && (n == 3 || mloc == 0 || mloc == n - 2)) {
        kind = 1;
        f = std::min(mloc, n - 3);
        x24 = 24 * (mloc - f) + mu24;
      } else {
        f = mloc - 1;
        x24 = mu24;
        kind = job.kernel == 2 ? 2 : job.kernel == 3 ? 3 : 10 + job.kernel - 4;
      }
      if (kind >= 10) {
        for (int tp = 0; tp < 4; tp++) c[tp] = loaded[kind - 10][x24][tp];
        ntap = 4;
      } else if (kind >= 0) {
        ntap = kernel_taps(kind, x24, c);
      }
      int32_t cs, sn;
      phasor(sig, i, cs, sn);
      for (int a = 0; a < 4; a++) {
        int64_t yr = 0, yi = 0;
        for (int tp = 0; tp < ntap; tp++) {
          int u = u0 + f + tp;
          yr += (int64_t)c[tp] * hr[l][a][u];
          yi += (int64_t)c[tp] * hi[l][a][u];
        }
        int32_t r = sat16(rnd(yr, 14));
        int32_t q = sat16(rnd(yi, 14));
        Cplx16& o = ent.row[l * 4 + a][i];
        o.re = sat16(rnd((int64_t)r * cs + (int64_t)q * sn, 14));
        o.im = sat16(rnd((int64_t)q * cs - (int64_t)r * sn, 14));
      }
    }
  }

  // residual covariance per bundle
  std::vector<Sums> sums(nseg);
  for (int g = 0; g < job.ngroup && g < 3; g++) {
    const Group& G = grp[g];
    if (G.layers == 0) continue;
    int units_prb = 12 / G.span;
    if (G.layers < L[g]) {
      int scale = bias_scale(job.kernel, G.cls, G.layers, L[g]);
      for (int i = 0; i < nsc; i++) {
        if (gof[i] != g) continue;
        int kprime = G.lf == 2 ? nth[i] % 2 : 0;
        for (int s = 0; s < nsym; s++) {
          int32_t xr[4], xi[4];
          for (int a = 0; a < 4; a++) {
            int64_t pr = 0, pi = 0;
            for (int l : G.layer_list) {
              int sg = sign(l, kprime, s);
              pr += sg * ent.row[l * 4 + a][i].re;
              pi += sg * ent.row[l * 4 + a][i].im;
            }
            xr[a] = sat16(vr[s][a][i] - pr);
            xi[a] = sat16(vi[s][a][i] - pi);
          }
          accumulate(sums[ent.bundle[i]], xr, xi, scale);
        }
      }
    } else {
      static const int inner[5] = {0, 13377, 18919, 0, 26755};
      static const int edge[5] = {0, 11585, 16384, 0, 23170};
      for (int b = 0; b < nseg; b++) {
        int u0 = units_prb * (seg_first[b] - job.prb_start);
        int n = units_prb * seg_len[b];
        if (n < 2) continue;
        for (int j = 0; j < n; j++) {
          for (int l : G.layer_list) {
            int32_t xr[4], xi[4];
            int u = u0 + j;
            for (int a = 0; a < 4; a++) {
              if (j > 0 && j < n - 1) {
                xr[a] = sat16(hr[l][a][u] - rnd((int64_t)hr[l][a][u - 1] + hr[l][a][u + 1], 1));
                xi[a] = sat16(hi[l][a][u] - rnd((int64_t)hi[l][a][u - 1] + hi[l][a][u + 1], 1));
              } else {
                int v = j == 0 ? u + 1 : u - 1;
                xr[a] = sat16(hr[l][a][u] - hr[l][a][v]);
                xi[a] = sat16(hi[l][a][u] - hi[l][a][v]);
              }
            }
            bool interior = j > 0 && j < n - 1;
            accumulate(sums[b], xr, xi, interior ? inner[L[g]] : edge[L[g]]);
          }
        }
      }
    }
  }
  Sums symbol;
  ent.cov.resize(nseg);
  for (int b = 0; b < nseg; b++) {
    symbol.add(sums[b]);
    ent.cov[b] = cov_record(sums[b].n ? sums[b] : symbol, eh, job.pscale);
  }

  // measurements on layer 0's group, and the mean delay for the next rs symbol
  if (job.rank >= 1) {
    int g = job.lmap[0] & 3;
    const Group& G = grp[g];
    int units_prb = 12 / G.span;
    int nu = nunits[g];
    std::vector<int> seg_of(nu, 0), first_of_seg(nu, 0), pos_in_seg(nu, 0);
    for (int b = 0; b < nseg; b++) {
      int u0 = units_prb * (seg_first[b] - job.prb_start);
      int n = units_prb * seg_len[b];
      for (int j = 0; j < n && u0 + j < nu; j++) {
        seg_of[u0 + j] = b;
        pos_in_seg[u0 + j] = j;
      }
    }
    C64s c1, c1s, c2;
    uint64_t p = 0;
    for (int j = 0; j < nu; j++) {
      for (int a = 0; a < 4; a++)
        p += (uint64_t)((int64_t)hr[0][a][j] * hr[0][a][j] + (int64_t)hi[0][a][j] * hi[0][a][j]);
      if (j >= 1024) continue;
      for (int a = 0; a < 4; a++) {
        int64_t r1 = hr[0][a][j], i1 = hi[0][a][j];
        if (pos_in_seg[j] >= 1) {
          int64_t r0 = hr[0][a][j - 1], i0 = hi[0][a][j - 1];
          c1.re += r1 * r0 + i1 * i0;
          c1.im += i1 * r0 - r1 * i0;
        }
        // c1s takes the lag-1 terms of the units that c2 takes
        if (pos_in_seg[j] >= 2) {
          int64_t r0 = hr[0][a][j - 1], i0 = hi[0][a][j - 1];
          c1s.re += r1 * r0 + i1 * i0;
          c1s.im += i1 * r0 - r1 * i0;
          r0 = hr[0][a][j - 2];
          i0 = hi[0][a][j - 2];
          c2.re += r1 * r0 + i1 * i0;
          c2.im += i1 * r0 - r1 * i0;
        }
      }
    }
    Vec v1 = vectorize(c1), v1s = vectorize(c1s), v2 = vectorize(c2);
    int64_t rd = (int64_t)std::floor(65536.0 / G.span + 0.5);
    int64_t r = (c1.re || c1.im) ? -rnd((int64_t)v1.angle * rd, 12) : 0;
    int32_t next = sext((uint32_t)(sig + rnd(r, 1)), 20);

    // units back in the page's phase, at the subcarrier of each unit's last pilot
    std::vector<C64s> o;
    for (int j = 0; j < nu && j < 1024; j++) {
      int last_n = j * G.lf + G.lf - 1;
      int sc = 0;
      for (int i = 0; i < nsc; i++)
        if (gof[i] == g && nth[i] == last_n) {
          sc = i;
          break;
        }
      int32_t cs, sn;
      phasor(sig, sc, cs, sn);
      C64s x;
      for (int a = 0; a < 4; a++) {
        int64_t orr = sat16(rnd((int64_t)hr[0][a][j] * cs + (int64_t)hi[0][a][j] * sn, 14));
        int64_t oi = sat16(rnd((int64_t)hi[0][a][j] * cs - (int64_t)hr[0][a][j] * sn, 14));
        x.ant_re[a] = orr;
        x.ant_im[a] = oi;
      }
      o.push_back(x);
    }
    C64s x0, x1;
    int d = 0;
    bool compare = kept_valid && kept_tag == job.tag && kept_slot == job.slot &&
                   kept_epoch == p0.epoch && kept.size() == o.size() && kept_sym < ent.sym;
    int eh_prev = kept_eh;
    ent.cfo_first = kept_sym;
    if (compare) {
      d = ent.sym - kept_sym;
      for (size_t j = 0; j < o.size(); j++)
        for (int a = 0; a < 4; a++) {
          x0.re += o[j].ant_re[a] * kept[j].ant_re[a] + o[j].ant_im[a] * kept[j].ant_im[a];
          x0.im += o[j].ant_im[a] * kept[j].ant_re[a] - o[j].ant_re[a] * kept[j].ant_im[a];
          if (pos_in_seg[j] >= 1) {
            x1.re += o[j].ant_re[a] * kept[j - 1].ant_re[a] + o[j].ant_im[a] * kept[j - 1].ant_im[a];
            x1.im += o[j].ant_im[a] * kept[j - 1].ant_re[a] - o[j].ant_re[a] * kept[j - 1].ant_im[a];
          }
        }
    }
    kept = o;
    kept_valid = true;
    kept_tag = job.tag;
    kept_slot = job.slot;
    kept_sym = ent.sym;
    kept_epoch = p0.epoch;
    kept_eh = eh;

    auto div = [](__int128 num, __int128 den) -> int64_t {
      if (den <= 0) return 0xffffffffll;
      __int128 q = num / den;
      return q > 0xffffffff ? 0xffffffffll : (int64_t)q;
    };
    int log2n = p0.log2;
    // mean delay and rsrp
    int64_t mean = clamp(((int64_t)sig + r) >> (12 - log2n), -32768, 32767);
    int64_t q = nu ? div(p, 4 * (int64_t)nu) : 0;
    int eq = std::max(0, bitlen((uint64_t)q) - 16);
    uint32_t rsrp = nu ? (uint32_t)((q >> eq) & 0xffff) | ((uint32_t)(sat6(2 * eh + 4 + eq) & 63) << 16) : 0;
    // delay spread
    int64_t spread = 0;
    if ((c1s.re || c1s.im) && (c2.re || c2.im)) {
      int64_t rr = std::min<int64_t>(65535, div((__int128)v2.mag << (v2.n + 16), (__int128)v1s.mag << v1s.n));
      int64_t aa = div(((__int128)4294967296ll - (__int128)rr * rr) << 16, (__int128)4 * rr * rr - 4294967296ll);
      int64_t isq = (int64_t)isqrt((uint64_t)aa << 16);
      static const int kd_of[13] = {0, 0, 5215, 0, 2608, 0, 1738, 0, 0, 0, 0, 0, 869};
      spread = clamp(rnd(isq * kd_of[G.span], 24 - log2n), -32768, 32767);
    }
    // residual cfo and doppler
    int64_t cfo = 0, doppler = 0;
    if (compare && (x0.re || x0.im)) {
      Vec vx0 = vectorize(x0);
      int64_t cs_d = (int64_t)std::floor(65536.0 * 128 / (137.0 * d) + 0.5);
      cfo = clamp(rnd((int64_t)vx0.angle * cs_d, 16), -32768, 32767);
    }
    if (compare && (c1.re || c1.im) && (x1.re || x1.im)) {
      Vec vx1 = vectorize(x1);
      // x1 pairs units of two estimates, each in its own scale, so both exponents enter the ratio
      int k = vx1.n + 16 + eh_prev - v1.n - eh;
      // magnitudes are below 2^18, so a shift past 100 bits gives the same floor as 100 bits
      int shift = std::min(100, std::abs(k));
      int64_t ratio = k >= 0 ? div((__int128)vx1.mag << shift, (__int128)v1.mag)
                             : div((__int128)vx1.mag, (__int128)v1.mag << shift);
      int64_t rho = std::min<int64_t>(65535, ratio);
      int64_t u = 65536 - rho;
      int64_t vv = u + rnd(u * u, 18);
      int64_t x = 2 * (int64_t)isqrt((uint64_t)vv << 16);
      double fscs = p0.scs ? 30000.0 : 15000.0;
      int64_t kf = (int64_t)std::floor(65536.0 * fscs * 128 / (2 * M_PI * 137.0 * d) + 0.5);
      doppler = std::min<int64_t>(65535, rnd(x * kf, 32));
    }
    ent.rs_record[0] = 0x05u | (6u << 8) | ((uint32_t)(job.tag & 15) << 12) | ((uint32_t)(ent.sym & 15) << 16);
    ent.rs_record[1] = (uint32_t)(p0.slot & 0xffff);
    ent.rs_record[2] = 0;
    ent.rs_record[3] = rsrp;
    ent.rs_record[4] = (uint32_t)(mean & 0xffff) | ((uint32_t)(spread & 0xffff) << 16);
    ent.rs_record[5] = (uint32_t)(cfo & 0xffff) | ((uint32_t)(doppler & 0xffff) << 16);
    ent.cfo_valid = compare;
    sigma = next;
    tref = t_new;
    have_slope = true;
  }

  // noise variance of the whole symbol
  CovRec whole = cov_record(symbol, eh, job.pscale);
  ent.rs_record[2] = whole.nv & 0xffff;
  ent.rs_record[2] |= (uint32_t)(whole.exp & 63) << 16;
  return ent;
}

std::vector<int> Chest::entry_list(const Job& job, int l) {
  std::vector<int> rs;
  for (int i = 0; i < job.estimates(); i++) rs.push_back(job.rs_symbol(i));
  std::vector<int> out;
  int n = (int)rs.size();
  int latest = -1;
  for (int i = 0; i < n; i++)
    if (rs[i] <= l) latest = i;
  if (job.tmode == 0) {
    out.push_back(latest >= 0 ? latest : 0);
  } else if (job.tmode == 1) {
    if (!job.extrap) {
      int before = -1, after = -1, own = -1;
      for (int i = 0; i < n; i++) {
        if (rs[i] < l) before = i;
        if (rs[i] > l && after < 0) after = i;
        if (rs[i] == l) own = i;
      }
      if (own >= 0) {
        out.push_back(own);
      } else if (before >= 0 && after >= 0) {
        out.push_back(before);
        out.push_back(after);
      } else {
        // the nearest one alone
        int best = 0;
        for (int i = 1; i < n; i++)
          if (std::abs(rs[i] - l) < std::abs(rs[best] - l)) best = i;
        out.push_back(best);
      }
    } else {
      if (latest >= 1) {
        out.push_back(latest - 1);
        out.push_back(latest);
      } else {
        out.push_back(latest >= 0 ? latest : 0);
      }
    }
  } else {
    if (!job.extrap) {
      for (int i = 0; i < n; i++) out.push_back(i);
    } else if (latest >= 0) {
      for (int i = 0; i <= latest; i++) out.push_back(i);
    } else {
      out.push_back(0);
    }
  }
  return out;
}

TiOut Chest::interpolate(const Job& job, int l, const std::vector<const Entry*>& ent) {
  TiOut out;
  int n = (int)ent.size();
  int w[4] = {0, 0, 0, 0};
  if (job.tmode == 0) {
    w[0] = 1024;
  } else if (job.tmode == 1) {
    if (n == 1) {
      w[0] = 1024;
    } else {
      int ia = ent[0]->sym < ent[1]->sym ? 0 : 1;
      int ib = 1 - ia;
      int a = ent[ia]->sym, b = ent[ib]->sym;
      int d = b - a;
      int64_t rr = d ? (int64_t)std::floor(65536.0 / d + 0.5) : 0;
      w[ib] = (int)rnd((int64_t)(l - a) * rr, 6);
      w[ia] = 1024 - w[ib];
    }
  } else {
    for (int k = 0; k < n && k < 4; k++) w[k] = (int16_t)wiener[job.tset][l][k];
  }
  out.nsc = ent[0]->nsc;
  out.bundle = ent[0]->bundle;
  for (int y = 0; y < 4; y++) {
    int x = -1000;
    for (int k = 0; k < n; k++)
      if (w[k] != 0) x = std::max(x, ent[k]->exp[y]);
    if (x == -1000) x = ent[0]->exp[y];
    out.exp[y] = x;
    for (int a = 0; a < 4; a++) {
      int link = y * 4 + a;
      out.row[link].assign(out.nsc, Cplx16());
      for (int i = 0; i < out.nsc; i++) {
        int64_t sr = 0, si = 0;
        for (int k = 0; k < n; k++) {
          if (w[k] == 0) continue;
          int s = std::min(x - ent[k]->exp[y], 31);
          sr += ((int64_t)w[k] * ent[k]->row[link][i].re) >> s;
          si += ((int64_t)w[k] * ent[k]->row[link][i].im) >> s;
        }
        out.row[link][i].re = sat16(rnd(sr, 10));
        out.row[link][i].im = sat16(rnd(si, 10));
      }
    }
  }
  static const int64_t rn[5] = {0, 16384, 8192, 5461, 4096};
  int used = 0;
  for (int k = 0; k < n; k++)
    if (w[k] != 0) used++;
  out.cov.resize(ent[0]->cov.size());
  for (size_t b = 0; b < out.cov.size(); b++) {
    int x = -1000;
    for (int k = 0; k < n; k++)
      if (w[k] != 0) x = std::max(x, ent[k]->cov[b].exp);
    if (used == 0) continue;
    CovRec& c = out.cov[b];
    c.exp = x;
    int64_t nv = 0;
    for (int f = 0; f < 16; f++) {
      int64_t s = 0;
      for (int k = 0; k < n; k++)
        if (w[k] != 0) s += (int64_t)ent[k]->cov[b].field[f] >> std::min(x - ent[k]->cov[b].exp, 63);
      c.field[f] = sat16(rnd(s * rn[used], 14));
    }
    for (int k = 0; k < n; k++)
      if (w[k] != 0) nv += (int64_t)ent[k]->cov[b].nv >> std::min(x - ent[k]->cov[b].exp, 63);
    c.nv = (uint32_t)rnd(nv * rn[used], 14);
  }
  return out;
}

}  // namespace fim
