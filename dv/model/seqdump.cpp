#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "fi_wave.h"

using namespace fiw;

static void print_c(const cd& v) { std::printf("%.12g %.12g\n", v.real(), v.imag()); }

int main(int argc, char** argv) {
  if (argc < 2) return 2;
  auto arg = [&](int i) { return i < argc ? std::strtoll(argv[i], nullptr, 0) : 0; };
  const char* cmd = argv[1];
  if (!std::strcmp(cmd, "gold")) {
    std::vector<uint8_t> c = gold((uint32_t)arg(2), (int)arg(3), (int)arg(4));
    for (uint8_t b : c) std::printf("%d\n", b);
  } else if (!std::strcmp(cmd, "pss")) {
    for (int v : pss((int)arg(2))) std::printf("%d\n", v);
  } else if (!std::strcmp(cmd, "sss")) {
    for (int v : sss((int)arg(2), (int)arg(3))) std::printf("%d\n", v);
  } else if (!std::strcmp(cmd, "pbchdmrs")) {
    for (const cd& v : pbch_dmrs((int)arg(2), (int)arg(3), (int)arg(4), (int)arg(5))) print_c(v);
  } else if (!std::strcmp(cmd, "qam")) {
    int qm = (int)arg(2);
    for (int i = 3; i < argc; i++) print_c(qam((uint32_t)arg(i), qm));
  } else if (!std::strcmp(cmd, "cinit")) {
    std::printf("%u\n", pdsch_dmrs_cinit((int)arg(2), (int)arg(3), (int)arg(4), (int)arg(5),
                                         (int)arg(6)));
  } else if (!std::strcmp(cmd, "grid") || !std::strcmp(cmd, "wave")) {
    // fft_log2 scs n_prb carrier_step then a list of signals
    Wave w;
    w.num.fft_log2 = (int)arg(2);
    w.num.scs = (int)arg(3);
    w.num.n_prb = (int)arg(4);
    w.chan.carrier_step = (uint32_t)arg(5);
    w.chan.snr_db = 300;
    w.chan.rx = 1;
    w.chan.tx = 1;
    int i = 6;
    while (i < argc) {
      if (!std::strcmp(argv[i], "ssb")) {
        SsbBurst b;
        b.first_sym = (int)arg(i + 1);
        b.sc0 = (int)arg(i + 2);
        b.n_id1 = (int)arg(i + 3);
        b.n_id2 = (int)arg(i + 4);
        b.i_ssb = (int)arg(i + 5);
        b.n_hf = (int)arg(i + 6);
        b.l_max = (int)arg(i + 7);
        w.ssb.push_back(b);
        i += 8;
      } else if (!std::strcmp(argv[i], "dmrs")) {
        // type, symbol, prb start, prb count, n_id, slot, group of layer 0, qm
        Occasion o;
        int type = (int)arg(i + 1);
        int l = (int)arg(i + 2);
        o.rs_mask = (uint16_t)(1 << l);
        o.data_mask = (uint16_t)arg(i + 9);
        o.prb_start = (int)arg(i + 3);
        o.prb_count = (int)arg(i + 4);
        o.slot = 0;
        o.pat.pair = type == 2;
        o.pat.spacing = type == 2 ? 6 : 2;
        o.pat.gstep = type == 2 ? 2 : 1;
        o.pat.ngroup = type == 2 ? 3 : 2;
        o.layer[0].group = (int)arg(i + 7);
        o.nodata_mask = 1;
        o.qm = (int)arg(i + 8);
        for (int g = 0; g < 3; g++)
          o.cinit[l][g] = pdsch_dmrs_cinit(14 * (int)arg(i + 6), l, (int)arg(i + 5), 0, g);
        w.occ.push_back(o);
        i += 10;
      } else {
        return 2;
      }
    }
    w.build();
    if (!std::strcmp(cmd, "grid")) {
      for (int l = 0; l < 14; l++)
        for (int a = 0; a < w.num.nsc(); a++) print_c(w.grid[0][l][a]);
    } else {
      for (const cd& v : w.txsig[0]) print_c(v);
    }
  } else {
    return 2;
  }
  return 0;
}
