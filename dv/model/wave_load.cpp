#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "fi_wave.h"

namespace fiw {

// a case folder written by the double model's export: case.txt and one hex file per lane
bool Wave::load(const std::string& folder, std::string& error) {
  *this = Wave();
  std::string path = folder + "/case.txt";
  FILE* f = std::fopen(path.c_str(), "r");
  if (!f) {
    error = "cannot open " + path;
    return false;
  }
  int length = -1;
  int seen = 0;
  char key[64];
  long value;
  while (std::fscanf(f, "%63s %ld", key, &value) == 2) {
    if (!std::strcmp(key, "fft_log2")) num.fft_log2 = (int)value;
    else if (!std::strcmp(key, "scs")) num.scs = (int)value;
    else if (!std::strcmp(key, "n_prb")) num.n_prb = (int)value;
    else if (!std::strcmp(key, "slots")) nslots = (int)value;
    else if (!std::strcmp(key, "placement")) chan.lead = (int)value;
    else if (!std::strcmp(key, "samples")) length = (int)value;
    else continue;
    seen++;
  }
  bool complete = std::feof(f) && seen == 6;
  std::fclose(f);
  if (!complete || length <= 0) {
    error = path + " lacks a field or has a malformed line";
    return false;
  }

  for (int a = 0; a < 4; a++) {
    path = folder + "/rx" + std::to_string(a) + ".hex";
    f = std::fopen(path.c_str(), "r");
    if (!f) {
      error = "cannot open " + path;
      return false;
    }
    samples[a].reserve(length);
    unsigned word;
    while (std::fscanf(f, "%x", &word) == 1) samples[a].push_back((int32_t)word);
    bool clean = std::feof(f);
    std::fclose(f);
    if (!clean || (int)samples[a].size() != length) {
      error = path + " does not hold " + std::to_string(length) + " words";
      return false;
    }
  }
  return true;
}

}  // namespace fiw
