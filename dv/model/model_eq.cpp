#include <algorithm>
#include <cmath>

#include "fi_model.h"

namespace fim {

namespace {

struct C64 {
  int64_t re = 0;
  int64_t im = 0;
};

C64 mul(C64 a, C64 b) { return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }
C64 cj(C64 a) { return {a.re, -a.im}; }
C64 add(C64 a, C64 b) { return {a.re + b.re, a.im + b.im}; }

int64_t rnd(int64_t x, int s) {
  if (s > 0) return (x + (int64_t(1) << (s - 1))) >> s;
  if (s == 0) return x;
  return x * (int64_t(1) << -s);
}
int64_t satn(int64_t v, int n) {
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
uint64_t mag(int64_t v) { return (uint64_t)(v >= 0 ? v : -1 - v); }

// normalization of a set of n-bit values, returns the exponent growth d
int lrs(const std::vector<int64_t*>& set, int n) {
  uint64_t acc = 0;
  for (int64_t* p : set) acc |= mag(*p);
  return n - 1 - bitlen(acc);
}
int norm_round(const std::vector<int64_t*>& set, int n) {
  int k = lrs(set, n);
  for (int64_t* p : set) *p = satn(rnd(*p * (int64_t(1) << k), n - 16), 16);
  return n - 16 - k;
}
int norm_trunc(const std::vector<int64_t*>& set, int n) {
  int k = lrs(set, n);
  for (int64_t* p : set) *p = (*p * (int64_t(1) << k)) >> (n - 16);
  return n - 16 - k;
}
int64_t top16(uint64_t v) {
  int b = bitlen(v);
  return b >= 16 ? (int64_t)(v >> (b - 16)) : (int64_t)(v << (16 - b));
}

int64_t recip(int64_t x) {
  const int w = 16, t = 8, s = 10;
  int i = (int)((x >> (w - 1 - t)) & ((1 << t) - 1));
  int64_t y0 = ((int64_t(1) << (s + t + 2)) / ((int64_t(1) << (t + 1)) + 2 * i + 1) + 1) / 2;
  int64_t p = x * y0;
  int64_t e = (int64_t(1) << (w + 2)) - (p >> (s - 2));
  int64_t y1 = y0 * e;
  return std::min((y1 + (int64_t(1) << (s + 1))) >> (s + 2), int64_t(1) << (w - 1));
}

int64_t lg(int64_t m) {
  static int64_t lt[33];
  static bool ready = false;
  if (!ready) {
    for (int i = 0; i <= 32; i++) lt[i] = (int64_t)std::floor(4096.0 * std::log2(1.0 + i / 32.0) + 0.5);
    ready = true;
  }
  int i = (int)((m >> 10) & 31);
  int64_t f = m & 1023;
  return lt[i] + rnd((lt[i + 1] - lt[i]) * f, 10);
}

// hermitian ldl core: diag d, lower terms low[i][j] (i > j)
struct Core {
  int64_t r[4];
  int rho[4];
  bool clamp[4];
  C64 x[4][4];  // inverse unit lower factor, 22 fraction bits, below the diagonal
};

Core ldl(const int64_t d[4], const C64 low[4][4], int64_t floor_f) {
  Core out;
  int64_t sd[4];
  C64 sl[4][4];
  for (int i = 0; i < 4; i++) {
    sd[i] = d[i] * 65536;
    for (int j = 0; j < i; j++) sl[i][j] = {low[i][j].re * 65536, low[i][j].im * 65536};
    for (int j = 0; j < 4; j++) out.x[i][j] = {};
  }
  for (int k = 0; k < 4; k++) {
    int64_t sd0[4];
    C64 sl0[4][4], x0[4][4];
    for (int i = 0; i < 4; i++) {
      sd0[i] = sd[i];
      for (int j = 0; j < 4; j++) {
        sl0[i][j] = sl[i][j];
        x0[i][j] = out.x[i][j];
      }
    }
    int64_t p = sd0[k];
    out.clamp[k] = p < floor_f;
    int64_t pu = std::max(p, floor_f);
    int b = bitlen((uint64_t)pu);
    out.r[k] = recip(top16((uint64_t)pu));
    out.rho[k] = 2 - b;
    if (k == 3) break;

    C64 o[4], l[4];
    int eo[4], el[4];
    for (int i = k + 1; i < 4; i++) {
      o[i] = sl0[i][k];
      int dd = norm_trunc({&o[i].re, &o[i].im}, 34);
      eo[i] = dd - 16;
      l[i] = {satn(rnd(o[i].re * out.r[k], 15), 16), satn(rnd(o[i].im * out.r[k], 15), 16)};
      el[i] = eo[i] + out.rho[k] + 15;
    }
    for (int i = k + 1; i < 4; i++) {
      for (int j = k + 1; j <= i; j++) {
        C64 pr = mul(l[i], cj(o[j]));
        int s = el[i] + eo[j] + 16;
        int64_t tr = satn(rnd(pr.re, -s), 34);
        int64_t ti = satn(rnd(pr.im, -s), 34);
        if (i == j) {
          sd[i] = satn(sd0[i] - tr, 34);
        } else {
          sl[i][j] = {satn(sl0[i][j].re - tr, 34), satn(sl0[i][j].im - ti, 34)};
        }
      }
    }
    for (int i = k + 1; i < 4; i++) {
      out.x[i][k] = {satn(-satn(rnd(l[i].re, -(el[i] + 22)), 32), 32),
                     satn(-satn(rnd(l[i].im, -(el[i] + 22)), 32), 32)};
      for (int j = 0; j < k; j++) {
        C64 ox = x0[k][j];
        int dd = norm_trunc({&ox.re, &ox.im}, 32);
        C64 pr = mul(l[i], ox);
        int s = el[i] + dd;
        out.x[i][j] = {satn(x0[i][j].re - satn(rnd(pr.re, -s), 32), 32),
                       satn(x0[i][j].im - satn(rnd(pr.im, -s), 32), 32)};
      }
    }
  }
  return out;
}

struct BundleFactor {
  C64 t[4][4];  // lower triangular with diagonal
  int et = 0;
  int64_t r[4];
  int c[4];
  int er = 0;
};

BundleFactor bundle_factor(const CovRec& rec, bool irc, int ey) {
  BundleFactor bf;
  int64_t d[4];
  C64 low[4][4];
  static const int pi[6] = {0, 0, 0, 1, 1, 2};
  static const int pj[6] = {1, 2, 3, 2, 3, 3};
  for (int i = 0; i < 4; i++) {
    d[i] = irc ? std::max<int64_t>(rec.field[i], 0) : (int64_t)rec.nv;
    for (int j = 0; j < 4; j++) low[i][j] = {};
  }
  if (irc)
    for (int k = 0; k < 6; k++)
      low[pj[k]][pi[k]] = {rec.field[4 + 2 * k], -(int64_t)rec.field[5 + 2 * k]};
  if (d[0] == 0 && d[1] == 0 && d[2] == 0 && d[3] == 0) {
    for (int i = 0; i < 4; i++) {
      d[i] = 16384;
      for (int j = 0; j < 4; j++) low[i][j] = {};
    }
    bf.er = -64;
  } else {
    std::vector<int64_t*> set;
    for (int i = 0; i < 4; i++) set.push_back(&d[i]);
    for (int k = 0; k < 6; k++) {
      set.push_back(&low[pj[k]][pi[k]].re);
      set.push_back(&low[pj[k]][pi[k]].im);
    }
    bf.er = rec.exp + norm_round(set, 17);
  }
  // absolute floor: the power of half an lsb of the aligned page word
  int fe = 2 * ey + 14 - bf.er;
  if (fe > 30) {
    int sh = std::min(fe - 30, 16);
    for (int i = 0; i < 4; i++) {
      d[i] = rnd(d[i], sh);
      for (int j = 0; j < i; j++) low[i][j] = {rnd(low[i][j].re, sh), rnd(low[i][j].im, sh)};
    }
    bf.er = 2 * ey - 16;
    fe = 30;
  }
  int64_t fabs_term = fe >= 0 ? (int64_t(1) << fe) : 1;
  int64_t f = std::max<int64_t>((d[0] + d[1] + d[2] + d[3]) * 4, fabs_term);
  Core core = ldl(d, low, f);
  int s[4];
  int smax = -100000;
  for (int k = 0; k < 4; k++) {
    s[k] = (int)std::floor(core.rho[k] / 2.0);
    bf.c[k] = core.rho[k] - 2 * s[k];
    bf.r[k] = core.r[k];
    smax = std::max(smax, s[k]);
  }
  int64_t diag[4];
  C64 xs[4][4];
  for (int k = 0; k < 4; k++) {
    int sh = std::min(smax - s[k], 32);
    diag[k] = rnd(int64_t(1) << 22, sh);
    for (int j = 0; j < k; j++) xs[k][j] = {rnd(core.x[k][j].re, sh), rnd(core.x[k][j].im, sh)};
  }
  std::vector<int64_t*> set;
  for (int k = 0; k < 4; k++) set.push_back(&diag[k]);
  for (int k = 0; k < 4; k++)
    for (int j = 0; j < k; j++) {
      set.push_back(&xs[k][j].re);
      set.push_back(&xs[k][j].im);
    }
  int dd = norm_round(set, 32);
  bf.et = -22 + smax + dd;
  for (int k = 0; k < 4; k++) {
    for (int j = 0; j < 4; j++) bf.t[k][j] = {};
    bf.t[k][k] = {diag[k], 0};
    for (int j = 0; j < k; j++) bf.t[k][j] = xs[k][j];
  }
  return bf;
}

struct Solve {
  C64 w[4][4];  // layer, antenna
  int ew[4];
  int64_t v[4];
  int ev[4];
  int ea = 0;
  bool clamp[4];
};

Solve solve(const BundleFactor& bf, const C64 hs[4][4], int ehs, int rank, bool zf) {
  Solve out;
  // whitening
  C64 g[4][4];
  for (int k = 0; k < 4; k++)
    for (int l = 0; l < 4; l++) {
      C64 acc;
      for (int j = 0; j <= k; j++) acc = add(acc, mul(bf.t[k][j], hs[j][l]));
      g[k][l] = acc;
    }
  std::vector<int64_t*> set;
  for (int k = 0; k < 4; k++)
    for (int l = 0; l < 4; l++) {
      set.push_back(&g[k][l].re);
      set.push_back(&g[k][l].im);
    }
  int eg = bf.et + norm_round(set, 36);

  C64 p[4][4];
  for (int k = 0; k < 4; k++)
    for (int l = 0; l < 4; l++)
      p[k][l] = {satn(rnd(g[k][l].re * bf.r[k], 16 - bf.c[k]), 16),
                 satn(rnd(g[k][l].im * bf.r[k], 16 - bf.c[k]), 16)};

  C64 b[4][4];
  for (int l = 0; l < 4; l++)
    for (int j = 0; j <= l; j++) {
      C64 acc;
      for (int k = 0; k < 4; k++) acc = add(acc, mul(cj(g[k][l]), p[k][j]));
      b[l][j] = acc;
    }
  int eb = 2 * ehs - bf.er + 2 * eg + 16;

  // loading
  uint64_t acc = 0;
  for (int l = 0; l < rank; l++) {
    acc |= mag(b[l][l].re);
    for (int j = 0; j < l; j++) acc |= mag(b[l][j].re) | mag(b[l][j].im);
  }
  int bb = bitlen(acc);
  int top = zf ? bb : std::max(bb, 1 - eb);
  int sh = top - 14;
  int64_t lam = (!zf && -eb - sh >= 0) ? (int64_t(1) << std::min(-eb - sh, 62)) : 0;
  int64_t ad[4];
  C64 al[4][4];
  int64_t dsum = 0;
  for (int l = 0; l < 4; l++) {
    for (int j = 0; j < 4; j++) al[l][j] = {};
    if (l < rank) {
      ad[l] = satn(rnd(b[l][l].re, sh) + lam, 16);
      dsum += ad[l];
      for (int j = 0; j < l; j++) al[l][j] = {satn(rnd(b[l][j].re, sh), 16), satn(rnd(b[l][j].im, sh), 16)};
    } else {
      ad[l] = 16384;
    }
  }
  out.ea = eb + sh;
  Core core = ldl(ad, al, std::max<int64_t>(dsum * 16, 1));
  for (int k = 0; k < 4; k++) out.clamp[k] = core.clamp[k];

  // weight numerator
  C64 q[4][4];
  for (int l = 0; l < 4; l++)
    for (int j = 0; j < 4; j++) {
      C64 a2;
      for (int k = j; k < 4; k++) a2 = add(a2, mul(cj(p[k][l]), bf.t[k][j]));
      q[l][j] = a2;
    }
  set.clear();
  for (int l = 0; l < 4; l++)
    for (int j = 0; j < 4; j++) {
      set.push_back(&q[l][j].re);
      set.push_back(&q[l][j].im);
    }
  int eq = ehs - bf.er + eg + 16 + bf.et + norm_round(set, 36);

  // inverse factor of A
  int64_t u = int64_t(1) << 22;
  C64 n[4][4];
  set.clear();
  set.push_back(&u);
  for (int i = 0; i < 4; i++)
    for (int j = 0; j < 4; j++) {
      n[i][j] = j < i ? core.x[i][j] : C64();
      if (j < i) {
        set.push_back(&n[i][j].re);
        set.push_back(&n[i][j].im);
      }
    }
  int en = -22 + norm_round(set, 32);

  // first product and pivot scaling
  C64 uu[4][4];
  int eu[4];
  for (int l = 0; l < 4; l++) {
    C64 v[4];
    for (int j = 0; j < 4; j++) {
      C64 a3 = {u * q[l][j].re, u * q[l][j].im};
      for (int i = 0; i < l; i++) a3 = add(a3, mul(n[l][i], q[i][j]));
      v[j] = a3;
    }
    std::vector<int64_t*> row;
    for (int j = 0; j < 4; j++) {
      row.push_back(&v[j].re);
      row.push_back(&v[j].im);
    }
    int dv = norm_round(row, 36);
    for (int j = 0; j < 4; j++)
      uu[l][j] = {satn(rnd(v[j].re * core.r[l], 15), 16), satn(rnd(v[j].im * core.r[l], 15), 16)};
    eu[l] = dv + core.rho[l] + 15;
  }

  // weights
  for (int i = 0; i < 4; i++) {
    std::vector<int> kk;
    for (int k = i; k < rank; k++) kk.push_back(k);
    if (kk.empty()) kk.push_back(i);
    int e = -100000;
    for (int k : kk) e = std::max(e, eu[k]);
    C64 w[4];
    for (int j = 0; j < 4; j++) {
      C64 a4;
      for (int k : kk) {
        C64 t = k == i ? C64{u * uu[i][j].re, u * uu[i][j].im} : mul(uu[k][j], cj(n[k][i]));
        int s = std::min(e - eu[k], 40);
        a4 = add(a4, C64{rnd(t.re, s), rnd(t.im, s)});
      }
      w[j] = a4;
    }
    std::vector<int64_t*> row;
    for (int j = 0; j < 4; j++) {
      row.push_back(&w[j].re);
      row.push_back(&w[j].im);
    }
    int dw = norm_round(row, 36);
    for (int j = 0; j < 4; j++) out.w[i][j] = w[j];
    out.ew[i] = 2 * en + e + dw + eq - out.ea;
  }

  // mean square error
  for (int i = 0; i < 4; i++) {
    out.v[i] = 0;
    out.ev[i] = 0;
    if (i >= rank) continue;
    std::vector<std::pair<int64_t, int>> terms;
    terms.push_back({core.r[i] * 65536, core.rho[i] - 16});
    for (int k = i + 1; k < rank; k++) {
      uint64_t qq = (uint64_t)(n[k][i].re * n[k][i].re + n[k][i].im * n[k][i].im);
      if (qq == 0) continue;
      terms.push_back({top16(qq) * core.r[k], bitlen(qq) - 16 + 2 * en + core.rho[k]});
    }
    int ev = -100000;
    for (auto& t : terms) ev = std::max(ev, t.second);
    int64_t sum = 0;
    for (auto& t : terms) sum += rnd(t.first, std::min(ev - t.second, 40));
    out.v[i] = sum;
    out.ev[i] = ev;
  }
  return out;
}

}  // namespace

static bool is_data(const Job& job, int sc, bool isrs) {
  if (!isrs) return true;
  int p = sc % job.spacing;
  for (int g = 0; g < 3; g++) {
    if (!((job.nodata >> g) & 1)) continue;
    int pg = job.offset + g * job.gstep;
    if (p == pg || (job.pat && p == pg + 1)) return false;
  }
  return true;
}

std::vector<EqBeat> equalize(const Job& job, int sym, bool last, const Page* page, bool failed,
                             const TiOut* ti, bool isrs) {
  std::vector<EqBeat> out;
  int rank = std::min(std::max(job.rank, 1), 4);
  int first = 12 * job.prb_start;
  int nsc = 12 * job.prb_count;
  bool zf = (job.eqmode >> 1) & 1;
  bool irc = job.eqmode == 0;
  uint32_t clip = 0;
  if (page && !page->dropped && page->clip) clip = 1;
  std::vector<int> elems;
  for (int i = 0; i < nsc; i++)
    if (is_data(job, first + i, isrs)) elems.push_back(i);

  auto user = [&](int i, int layer, bool ill, bool fail) {
    return (uint32_t)(sym & 15) | ((uint32_t)((first + i) & 0xfff) << 4) | ((uint32_t)layer << 16) |
           ((uint32_t)(job.tag & 15) << 18) | (clip << 22) | ((uint32_t)ill << 23) |
           ((uint32_t)fail << 24);
  };

  if (failed || !page || page->dropped || !ti) {
    for (size_t e = 0; e < elems.size(); e++)
      for (int l = 0; l < rank; l++) {
        EqBeat b;
        b.data = (uint64_t)0x8000 << 32;
        b.user = user(elems[e], l, false, true);
        b.last = last && e + 1 == elems.size() && l == rank - 1;
        out.push_back(b);
      }
    return out;
  }

  // antenna alignment
  int ey = -1000;
  for (int a = 0; a < 4; a++) ey = std::max(ey, page->exp[a]);
  int eh = -1000;
  for (int l = 0; l < rank; l++) eh = std::max(eh, ti->exp[l]);

  auto channel = [&](int i, C64 h[4][4]) {
    for (int a = 0; a < 4; a++)
      for (int l = 0; l < 4; l++) {
        if (l < rank) {
          int s = std::min(eh - ti->exp[l], 16);
          const Cplx16& v = ti->row[l * 4 + a][i];
          h[a][l] = {rnd(v.re, s), rnd(v.im, s)};
        } else {
          h[a][l] = {};
        }
      }
  };

  std::vector<BundleFactor> factors(ti->cov.size());
  std::vector<bool> have(ti->cov.size(), false);
  bool pairs = rank >= 3 && !job.perre;
  size_t e = 0;
  while (e < elems.size()) {
    int i0 = elems[e];
    int n = 1;
    if (pairs && e + 1 < elems.size() && ti->bundle[elems[e + 1]] == ti->bundle[i0]) n = 2;
    int bidx = ti->bundle[i0];
    if (!have[bidx]) {
      factors[bidx] = bundle_factor(ti->cov[bidx], irc, ey);
      have[bidx] = true;
    }
    C64 h1[4][4], h2[4][4], hs[4][4];
    channel(i0, h1);
    int ehs = eh;
    if (n == 2) {
      channel(elems[e + 1], h2);
      for (int a = 0; a < 4; a++)
        for (int l = 0; l < 4; l++)
          hs[a][l] = {rnd(h1[a][l].re + h2[a][l].re, 1), rnd(h1[a][l].im + h2[a][l].im, 1)};
    } else {
      for (int a = 0; a < 4; a++)
        for (int l = 0; l < 4; l++) hs[a][l] = h1[a][l];
    }
    Solve sv = solve(factors[bidx], hs, ehs, rank, zf);

    for (int m = 0; m < n; m++) {
      int i = elems[e + m];
      C64 h[4][4];
      channel(i, h);
      C64 y[4];
      for (int a = 0; a < 4; a++) {
        int s = std::min(ey - page->exp[a], 16);
        const Cplx16& wv = page->word[a][first + i];
        y[a] = {rnd(wv.re, s), rnd(wv.im, s)};
      }
      for (int l = 0; l < rank; l++) {
        C64 x;
        int64_t g = 0;
        for (int a = 0; a < 4; a++) {
          x = add(x, mul(sv.w[l][a], y[a]));
          g += mul(sv.w[l][a], h[a][l]).re;
        }
        bool under = g <= 0;
        int64_t gn = 0;
        int ge = 0;
        if (!under) {
          int64_t gg = g;
          int k = lrs({&gg}, 36);
          gn = (g * (int64_t(1) << k)) >> 19;
          ge = 19 - k + sv.ew[l] + eh;
          if (ge <= -26) under = true;
        }
        if (under) {
          gn = 32768;
          ge = -25;
        }
        int64_t rg = recip(gn);
        C64 xm = x;
        int dx = norm_trunc({&xm.re, &xm.im}, 36);
        int64_t oi = satn(rnd(xm.re * rg, 15), 16);
        int64_t oq = satn(rnd(xm.im * rg, 15), 16);
        int64_t ex = satn(dx + sv.ew[l] + ey - ge - 15, 16);
        int64_t vn = top16((uint64_t)sv.v[l]);
        int bv = bitlen((uint64_t)sv.v[l]);
        int64_t mm = bv - 1 + sv.ev[l] - sv.ea;
        int64_t lgv = zf ? -(mm * 4096 + lg(vn))
                         : (int64_t)(ge + 15) * 4096 + lg(gn) - (mm * 4096 + lg(vn));
        int64_t sinr = satn(rnd(lgv * 49321, 18), 16);
        bool ill = under || (zf && sv.clamp[l]);
        if (ill) sinr = -32768;
        EqBeat b;
        b.data = ((uint64_t)(oi & 0xffff)) | ((uint64_t)(oq & 0xffff) << 16) |
                 ((uint64_t)(sinr & 0xffff) << 32) | ((uint64_t)(ex & 0xffff) << 48);
        b.user = user(i, l, ill, false);
        b.last = last && e + m + 1 == elems.size() && l == rank - 1;
        out.push_back(b);
      }
    }
    e += n;
  }
  return out;
}

int eq_mean_sinr(int64_t sum, int64_t count) {
  if (count == 0) return -32768;
  int64_t sg = sum;
  int k = lrs({&sg}, 40);
  int64_t sm = (sum * (int64_t(1) << k)) >> 24;
  int b = bitlen((uint64_t)count);
  int64_t rc = recip(top16((uint64_t)count));
  return (int)satn(rnd(sm * rc, k + b - 10), 16);
}

}  // namespace fim
