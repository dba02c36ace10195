#ifndef FI_WAVE_H
#define FI_WAVE_H

#include <complex>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

namespace fiw {

using cd = std::complex<double>;

// deterministic generators
struct Rng {
  uint64_t s;
  explicit Rng(uint64_t seed = 1) : s(seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull) {}
  uint64_t next() {
    s ^= s >> 12;
    s ^= s << 25;
    s ^= s >> 27;
    return s * 0x2545f4914f6cdd1dull;
  }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }
  double gauss();
  uint32_t bits(int n) { return n >= 32 ? (uint32_t)next() : (uint32_t)(next() >> (64 - n)); }
};

// sequences of TS 38.211 clauses 5.2.1, 7.4.1 and 7.4.2
std::vector<uint8_t> gold(uint32_t c_init, int length, int offset = 0);
std::vector<int> pss(int n_id2);
std::vector<int> sss(int n_id1, int n_id2);
uint32_t pbch_dmrs_cinit(int n_id, int i_ssb, int n_hf, int l_max);
std::vector<cd> pbch_dmrs(int n_id, int i_ssb, int n_hf, int l_max);
std::vector<cd> qpsk_seq(uint32_t c_init, int first, int count);
cd qam(uint32_t bits, int qm);
uint32_t pdsch_dmrs_cinit(int n_slot_sym, int l, int n_id, int n_scid, int lambda);

// numerology
struct Numerology {
  int fft_log2 = 8;
  int scs = 1;  // 0: 15 kHz, 1: 30 kHz
  int n_prb = 20;
  int fft() const { return 1 << fft_log2; }
  double fs() const { return fft() * (scs ? 30e3 : 15e3); }
  int cp(int sym) const;
  int sym_len(int sym) const { return fft() + cp(sym); }
  int slot_len() const;
  int sym_start(int sym) const;  // first CP sample, relative to the slot
  int nsc() const { return 12 * n_prb; }
};

// reference-signal pattern in the generic descriptor form
struct RsPattern {
  int pair = 0;     // 0: comb, 1: adjacent pairs
  int spacing = 2;  // period in subcarriers
  int offset = 0;   // subcarrier of group 0 within the period
  int gstep = 1;    // group-to-group step
  int ngroup = 2;   // groups the pattern defines
  int dbl = 0;      // double symbol
  int fcc = 1;      // frequency cover codes in use
};

struct LayerPort {
  int group = 0;
  int fcc = 0;
  int tcc = 0;
};

// one PDSCH, PDCCH or TRS occasion as the transmitter sends it
struct Occasion {
  int type = 0;  // FI_JOB_* code
  int slot = 0;
  uint16_t rs_mask = 0;
  uint16_t data_mask = 0;
  RsPattern pat;
  int nodata_mask = 0;  // cdm groups that carry no data
  int rank = 1;
  LayerPort layer[4];
  int prb_start = 0;
  int prb_count = 1;
  int ref_prb = 0;  // reference point of the sequence, carrier PRBs (signed)
  uint32_t cinit[14][3] = {};
  double dmrs_amp = 1.0;
  int qm = 2;
  uint64_t seed = 1;
};

struct SsbBurst {
  int slot = 0;
  int first_sym = 2;
  int sc0 = 0;  // carrier subcarrier of ssb subcarrier 0
  int n_id1 = 0;
  int n_id2 = 0;
  int i_ssb = 0;
  int n_hf = 0;
  int l_max = 4;
  uint64_t seed = 1;
};

struct Channel {
  int rx = 4;
  int tx = 4;
  double delay_spread = 0;  // rms, seconds
  double doppler = 0;       // max, Hz
  int fading = 0;           // 0: identity, 1: flat random, 2: tdl
  double snr_db = 200;
  double cfo_hz = 0;
  double sco_ppm = 0;
  double delay = 0;  // samples, may be fractional
  int step_at = -1;  // sample from which the steps below are added
  double step_cfo_hz = 0;
  double step_delay = 0;
  double level_db = 12;  // rms below full scale
  uint32_t carrier_step = 0;
  int clip_start = -1;
  int clip_len = 0;
  double clip_gain_db = 0;
  std::vector<std::pair<int, int>> full_scale;  // first sample and length, I at +full scale
  int lead = 0;  // samples of silence before slot 0
  int null_col = -1;  // tx port whose column is nearly zero
  uint64_t seed = 1;
};

class Wave {
 public:
  Numerology num;
  Channel chan;
  int nslots = 1;
  int slot0 = 0;
  std::vector<Occasion> occ;
  std::vector<SsbBurst> ssb;

  // per tx port grid [slot][sym][sc]
  std::vector<std::vector<cd>> grid[4];
  std::vector<int32_t> samples[4];  // packed Q:I per rx antenna
  std::vector<cd> txsig[4];         // per tx port, before the channel
  std::vector<cd> ideal[4];         // rx before noise and quantization
  double scale = 1.0;
  int nclip = 0;

  void build();
  bool load(const std::string& folder, std::string& error);
  int length() const { return (int)samples[0].size(); }
  uint32_t sample(int ant, int n) const {
    return (n >= 0 && n < length()) ? (uint32_t)samples[ant][n] : 0u;
  }
  int slot_start(int s) const { return chan.lead + (s - slot0) * num.slot_len(); }

 private:
  void map_ssb(const SsbBurst& b);
  void map_occ(const Occasion& o);
  std::vector<cd> modulate(int port);
  void apply_channel(std::vector<cd> tx[4], std::vector<cd> rx[4]);
  std::vector<cd>& sym_grid(int port, int slot, int sym);
};

void fft(std::vector<cd>& x, bool inverse);

}  // namespace fiw

#endif
