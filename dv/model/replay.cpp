#include <cstdio>
#include <string>
#include <vector>

#include "fi_model.h"
#include "fi_wave.h"

fiw::Wave& fi_wave_get();

namespace {

int fail(const std::string& what) {
  std::fprintf(stderr, "replay: %s\n", what.c_str());
  return 1;
}

}  // namespace

// receiver settings of the double model: fixed placement, loops off, no backoff, no carrier step
int main(int argc, char** argv) {
  if (argc != 3 && argc != 4) return fail("usage: replay CASE BEATS [STAGES]");
  std::string folder = argv[1];
  fiw::Wave& wave = fi_wave_get();
  std::string error;
  if (!wave.load(folder, error)) return fail(error);

  fim::Top top;
  top.cfg.scs = wave.num.scs;
  top.cfg.log2 = wave.num.fft_log2;
  top.cfg.n_prb = wave.num.n_prb;
  top.cfg.backoff = 0;
  top.cfg.carrier_step = 0;
  top.cfg.nco_word = 0;
  top.cfg.loop_en = 0;
  top.place_index = (uint32_t)wave.chan.lead;

  // descriptors, one job a line, tags in commit order
  std::string path = folder + "/descriptors.txt";
  FILE* f = std::fopen(path.c_str(), "r");
  if (!f) return fail("cannot open " + path);
  std::vector<int> tags;
  for (;;) {
    uint32_t w[24];
    int got = 0;
    while (got < 24 && std::fscanf(f, "%x", &w[got]) == 1) got++;
    if (got == 0) break;
    if (got != 24) {
      std::fclose(f);
      return fail(path + ": a line without 24 words");
    }
    int tag = (int)tags.size() & 15;
    top.add_job(w, tag);
    tags.push_back(tag);
  }
  bool clean = std::feof(f);
  std::fclose(f);
  if (!clean || tags.empty() || tags.size() > 16) return fail(path + ": malformed or no job");

  // coefficient window writes
  path = folder + "/coef.txt";
  f = std::fopen(path.c_str(), "r");
  if (!f) return fail("cannot open " + path);
  unsigned addr, data;
  while (std::fscanf(f, "%x %x", &addr, &data) == 2) top.coefs.push_back({(int)addr, data});
  clean = std::feof(f);
  std::fclose(f);
  if (!clean) return fail(path + ": malformed line");

  top.run(wave.length());

  FILE* out = std::fopen(argv[2], "w");
  if (!out) return fail(std::string("cannot write ") + argv[2]);
  for (size_t j = 0; j < tags.size(); j++) std::fprintf(out, "job %zu %d\n", j, tags[j]);
  size_t beats = 0;
  for (const fim::Packet& p : top.packets)
    for (const fim::EqBeat& b : p.beats) {
      std::fprintf(out, "%016llx %08x %d\n", (unsigned long long)b.data, b.user, b.last ? 1 : 0);
      beats++;
    }
  bool written = std::fclose(out) == 0;
  if (!written) return fail(std::string("cannot write ") + argv[2]);
  // pages and rs estimates, for comparing stage by stage with the double model
  if (argc == 4) {
    out = std::fopen(argv[3], "w");
    if (!out) return fail(std::string("cannot write ") + argv[3]);
    for (const fim::Page& p : top.pages)
      for (int a = 0; a < 4 && !p.dropped; a++) {
        std::fprintf(out, "page %d %d %d %d", p.slot, p.sym, a, p.exp[a]);
        for (const fim::Cplx16& v : p.word[a]) std::fprintf(out, " %d %d", v.re, v.im);
        std::fprintf(out, "\n");
      }
    for (size_t j = 0; j < top.entries.size(); j++)
      for (size_t i = 0; i < top.entries[j].size(); i++) {
        const fim::Entry& e = top.entries[j][i];
        for (int link = 0; link < 16 && !e.failed; link++) {
          if (e.row[link].empty()) continue;
          std::fprintf(out, "entry %zu %zu %d %d %d %d", j, i, e.sym, link / 4, link % 4, e.exp[link / 4]);
          for (const fim::Cplx16& v : e.row[link]) std::fprintf(out, " %d %d", v.re, v.im);
          std::fprintf(out, "\n");
        }
      }
    if (std::fclose(out) != 0) return fail(std::string("cannot write ") + argv[3]);
  }
  std::printf("replay: %zu jobs, %zu pages, %zu m_eq beats\n", tags.size(), top.pages.size(), beats);
  return beats ? 0 : fail("no m_eq beat");
}
