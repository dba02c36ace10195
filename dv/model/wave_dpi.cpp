#include <cstdio>
#include <memory>
#include <string>

#include "fi_wave.h"

using namespace fiw;

namespace {
std::unique_ptr<Wave> wave(new Wave);
}

Wave& fi_wave_get() { return *wave; }

extern "C" {

void fi_wave_clear() { wave.reset(new Wave); }

void fi_wave_num(int fft_log2, int scs, int n_prb, int nslots, int slot0) {
  wave->num.fft_log2 = fft_log2;
  wave->num.scs = scs;
  wave->num.n_prb = n_prb;
  wave->nslots = nslots;
  wave->slot0 = slot0;
}

void fi_wave_chan(int fading, int rx, int tx, double delay_spread_ns, double doppler_hz,
                  double snr_db, double cfo_hz, double sco_ppm, double delay, double level_db,
                  int carrier_step, int lead, int seed) {
  Channel& c = wave->chan;
  c.fading = fading;
  c.rx = rx;
  c.tx = tx;
  c.delay_spread = delay_spread_ns * 1e-9;
  c.doppler = doppler_hz;
  c.snr_db = snr_db;
  c.cfo_hz = cfo_hz;
  c.sco_ppm = sco_ppm;
  c.delay = delay;
  c.level_db = level_db;
  c.carrier_step = (uint32_t)carrier_step;
  c.lead = lead;
  c.seed = (uint32_t)seed;
}

void fi_wave_clip(int start, int len, double gain_db) {
  wave->chan.clip_start = start;
  wave->chan.clip_len = len;
  wave->chan.clip_gain_db = gain_db;
}

// I of every antenna at +full scale for len samples from start, on top of any clip burst
void fi_wave_full_scale(int start, int len) { wave->chan.full_scale.push_back({start, len}); }

// a frequency and a delay step from one sample on
void fi_wave_step(int at, double cfo_hz, double delay) {
  wave->chan.step_at = at;
  wave->chan.step_cfo_hz = cfo_hz;
  wave->chan.step_delay = delay;
}

void fi_wave_null_col(int col) { wave->chan.null_col = col; }

void fi_wave_ssb(int slot, int first_sym, int sc0, int n_id1, int n_id2, int i_ssb, int n_hf,
                 int l_max, int seed) {
  SsbBurst b;
  b.slot = slot;
  b.first_sym = first_sym;
  b.sc0 = sc0;
  b.n_id1 = n_id1;
  b.n_id2 = n_id2;
  b.i_ssb = i_ssb;
  b.n_hf = n_hf;
  b.l_max = l_max;
  b.seed = (uint32_t)seed;
  wave->ssb.push_back(b);
}

// layer map packs {tcc, fcc, group[1:0]} per layer, layer 0 lowest
int fi_wave_occ(int type, int slot, int rs_mask, int data_mask, int pair, int spacing, int offset,
                int gstep, int ngroup, int dbl, int fcc, int nodata, int rank, int lmap,
                int prb_start, int prb_count, int ref_prb, double dmrs_amp, int qm, int seed) {
  Occasion o;
  o.type = type;
  o.slot = slot;
  o.rs_mask = (uint16_t)rs_mask;
  o.data_mask = (uint16_t)data_mask;
  o.pat.pair = pair;
  o.pat.spacing = spacing;
  o.pat.offset = offset;
  o.pat.gstep = gstep;
  o.pat.ngroup = ngroup;
  o.pat.dbl = dbl;
  o.pat.fcc = fcc;
  o.nodata_mask = nodata;
  o.rank = rank;
  for (int y = 0; y < 4; y++) {
    int f = (lmap >> (4 * y)) & 15;
    o.layer[y].group = f & 3;
    o.layer[y].fcc = (f >> 2) & 1;
    o.layer[y].tcc = (f >> 3) & 1;
  }
  o.prb_start = prb_start;
  o.prb_count = prb_count;
  o.ref_prb = ref_prb;
  o.dmrs_amp = dmrs_amp;
  o.qm = qm;
  o.seed = (uint32_t)seed;
  wave->occ.push_back(o);
  return (int)wave->occ.size() - 1;
}

void fi_wave_cinit(int occ, int sym, int group, int c_init) {
  if (occ >= 0 && occ < (int)wave->occ.size() && sym >= 0 && sym < 14 && group >= 0 && group < 3)
    wave->occ[occ].cinit[sym][group] = (uint32_t)c_init;
}

int fi_wave_build() {
  wave->build();
  return wave->length();
}

// a case folder of the double model; its length in samples, -1 when it cannot be read
int fi_wave_load(const char* folder) {
  std::string error;
  if (wave->load(folder, error)) return wave->length();
  std::printf("ERROR fi_wave_load: %s\n", error.c_str());
  return -1;
}

// 0 fft_log2, 1 scs, 2 n_prb, 3 slots, 4 lead (placement index)
int fi_wave_info(int what) {
  switch (what) {
    case 0: return wave->num.fft_log2;
    case 1: return wave->num.scs;
    case 2: return wave->num.n_prb;
    case 3: return wave->nslots;
    default: return wave->chan.lead;
  }
}

int fi_wave_sample(int ant, int n) { return (int)wave->sample(ant & 3, n); }

int fi_wave_slot_start(int slot) { return wave->slot_start(slot); }

int fi_wave_nclip() { return wave->nclip; }

int fi_wave_pdsch_cinit(int n_slot_sym, int l, int n_id, int n_scid, int lambda) {
  return (int)pdsch_dmrs_cinit(n_slot_sym, l, n_id, n_scid, lambda);
}
}
