#include <cmath>

#include "fi_model.h"

namespace fim {

static int32_t sin_table(int k) { return (int32_t)std::lround(32767.0 * std::sin(2 * M_PI * k / 1024.0)); }

void Ingress::rotator(uint32_t p, int32_t& cs, int32_t& sn) {
  static int32_t table[257];
  static bool ready = false;
  if (!ready) {
    for (int k = 0; k <= 256; k++) table[k] = sin_table(k);
    ready = true;
  }
  uint32_t q32 = p + (1u << 21);
  uint32_t t = q32 >> 22;
  int quad = (int)(t >> 8);
  int k = (int)(t & 255);
  int64_t f = (int64_t)(q32 & ((1u << 22) - 1)) - (1 << 21);
  int64_t f16 = f >> 6;
  int64_t d = (f16 * 51472 + (1 << 16)) >> 17;
  int64_t sa, ca;
  switch (quad) {
    case 0:
      sa = table[k];
      ca = table[256 - k];
      break;
    case 1:
      sa = table[256 - k];
      ca = -table[k];
      break;
    case 2:
      sa = -table[k];
      ca = -table[256 - k];
      break;
    default:
      sa = -table[256 - k];
      ca = table[k];
      break;
  }
  sn = (int32_t)clamp(sa + ((d * ca + (1 << 21)) >> 22), -32767, 32767);
  cs = (int32_t)clamp(ca - ((d * sa + (1 << 21)) >> 22), -32767, 32767);
}

Cplx16 Ingress::rotate(Cplx16 x, int32_t cs, int32_t sn) {
  Cplx16 y;
  int64_t re = (int64_t)x.re * cs + (int64_t)x.im * sn;
  int64_t im = (int64_t)x.im * cs - (int64_t)x.re * sn;
  y.re = (int32_t)clamp((re + (1 << 14)) >> 15, -32768, 32767);
  y.im = (int32_t)clamp((im + (1 << 14)) >> 15, -32768, 32767);
  return y;
}

void Ingress::reset(int window) {
  *this = Ingress();
  log2win = window;
}

// held commands and the insert copy do not survive a flush. Clip counts and the power window
// restart with the first vector that leaves after it, which is the next one unless the test
// gave the indices that left during the flush.
void Ingress::flush(bool restart_now) {
  nco_pending = false;
  slip_pending = false;
  last = Vector();
  if (restart_now) restart_next = true;
  else quiet_flushes++;
}

void Ingress::nco_at(uint32_t index, uint32_t w) {
  nco_pending = true;
  nco_index = index;
  nco_word = w;
}

void Ingress::slip_at(uint32_t index, bool insert) {
  slip_pending = true;
  slip_insert = insert;
  slip_index = index;
}

void Ingress::emit(Vector v) {
  v.quiet = false;
  for (const Quiet& q : quiet) {
    if ((int32_t)(v.index - q.first) >= 0 && (int32_t)(v.index - q.restart) < 0) v.quiet = true;
    if (v.index == q.restart) restart_next = true;
  }
  v.restart = false;
  out.push_back(v);
  last = v;
  out_index++;
  if (v.quiet) return;

  if (restart_next) {
    out.back().restart = true;
    restart_measurement();
  }
  for (int a = 0; a < 4; a++) {
    if ((v.clip >> a) & 1) clip_count[a]++;
    pwr_sum[a] += (uint64_t)((int64_t)v.s[a].re * v.s[a].re + (int64_t)v.s[a].im * v.s[a].im);
  }
  if (++pwr_fill == (1u << log2win)) {
    for (int a = 0; a < 4; a++) {
      pwr[a] = (uint32_t)(pwr_sum[a] >> log2win);
      pwr_sum[a] = 0;
    }
    pwr_fill = 0;
    pwr_windows++;
  }
}

void Ingress::restart_measurement() {
  restart_next = false;
  for (int a = 0; a < 4; a++) {
    clip_count[a] = 0;
    pwr_sum[a] = 0;
  }
  pwr_fill = 0;
}

void Ingress::finish() {
  for (size_t k = 0; k < quiet_flushes && k < quiet.size(); k++)
    if ((int32_t)(out_index - quiet[k].restart) <= 0) restart_next = true;
  if (restart_next) restart_measurement();
}

void Ingress::input(const uint32_t raw[4]) {
  uint32_t target = out_index;
  uint32_t p = phase;

  // a word change by index applies from this sample on, its phase was built before
  if (nco_pending && (int32_t)(target - nco_index) >= 0) {
    word = nco_word;
    nco_pending = false;
  }
  phase = p + word;

  Vector v;
  int32_t cs, sn;
  rotator(p, cs, sn);
  for (int a = 0; a < 4; a++) {
    Cplx16 x;
    x.re = sext(raw[a] & 0xffff, 16);
    x.im = sext(raw[a] >> 16, 16);
    if (x.re == 32767 || x.re == -32768 || x.im == 32767 || x.im == -32768) v.clip |= 1 << a;
    v.s[a] = rotate(x, cs, sn);
  }

  if (slip_pending && (int32_t)(target - slip_index) >= 0) {
    slip_pending = false;
    if (!slip_insert) {
      slips++;
      return;
    }
    inserts++;
    Vector copy = last;
    copy.index = out_index;
    emit(copy);
  }
  v.index = out_index;
  emit(v);
}

}  // namespace fim
