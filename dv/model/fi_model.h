#ifndef FI_MODEL_H
#define FI_MODEL_H

#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

namespace fim {

// arithmetic helpers with the rounding the numerics documents use
inline int64_t floor_shift(int64_t v, int s) { return v >> s; }
inline int64_t round_shift(int64_t v, int s) { return s ? (v + (int64_t(1) << (s - 1))) >> s : v; }
inline int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return v < lo ? lo : v > hi ? hi : v; }
inline int32_t sext(uint64_t v, int bits) {
  uint64_t m = uint64_t(1) << (bits - 1);
  v &= (m << 1) - 1;
  return (int32_t)(int64_t)((v ^ m) - m);
}

struct Cplx16 {
  int32_t re = 0;
  int32_t im = 0;
};

void cordic_vector(int64_t x, int64_t y, int w, int iter, int angle_w, uint32_t& mag,
                   uint32_t& angle);

// one output vector of fi_ingress
struct Vector {
  uint32_t index = 0;
  Cplx16 s[4];
  uint8_t clip = 0;
  bool quiet = false;    // left while flush was high
  bool restart = false;  // first vector measured after a flush
};

// one symbol page of the ring
struct Page {
  int slot = 0;
  int sym = 0;
  int scs = 1;
  int log2 = 8;
  int n_prb = 0;
  int exp[4] = {0, 0, 0, 0};
  uint8_t clip = 0;
  int tref = 0;
  int epoch = 0;
  uint32_t first = 0;  // index of the first vector of the FFT window
  bool dropped = false;
  std::vector<Cplx16> word[4];
};

void twiddle(int m, int32_t& c, int32_t& s);
void fft_page(const std::vector<Cplx16> x[4], int k, uint32_t ramp, uint32_t cpe, int n_prb,
              Page& page);

// decoded job descriptor
struct Job {
  int tag = 0;
  int type = 0;
  int slot = 0;
  uint16_t rs_mask = 0;
  uint16_t data_mask = 0;
  int pat = 0, spacing = 2, offset = 0, gstep = 1, ngroup = 1, dbl = 0, fcc = 0, nodata = 0;
  int rank = 1;
  int lmap[4] = {0, 0, 0, 0};
  int prb_start = 0, prb_count = 1, bundle = 0;
  int pscale = 64, refoff = 0;
  int eqmode = 0, perre = 0, kernel = 0, tmode = 0, tset = 0, extrap = 0;
  uint32_t cinit[4][3] = {};
  // ssb
  int ssb_first = 0, kssb = 0, nid2 = 0, lmax8 = 0, nid1v = 0, nid1 = 0;
  bool flushed = false;  // retired by a flush before it output anything whole

  void decode(const uint32_t w[24]);
  int estimates() const;
  int rs_symbol(int i) const;  // first symbol of estimate i
};

struct CovRec {
  int32_t field[16] = {};
  int exp = 0;
  uint32_t nv = 0;
};

// one rs estimate as fi_tinterp stores it
struct Entry {
  int sym = 0;
  bool failed = false;
  int prb_start = 0;
  int nsc = 0;
  int exp[4] = {0, 0, 0, 0};
  std::vector<Cplx16> row[16];
  std::vector<CovRec> cov;    // one per bundle
  std::vector<int> bundle;    // bundle of each relative subcarrier
  uint32_t rs_record[6] = {};
  bool cfo_valid = false;
  int cfo_first = 0;  // earlier rs symbol of the cfo
};

// interpolated channel of one data symbol
struct TiOut {
  int nsc = 0;
  int exp[4] = {0, 0, 0, 0};
  std::vector<Cplx16> row[16];
  std::vector<CovRec> cov;
  std::vector<int> bundle;
};

class Chest {
 public:
  int32_t sigma = 0;  // 20-bit slope, 2^-20 turn per subcarrier
  int tref = 0;
  bool have_slope = false;
  int16_t loaded[2][24][4] = {};
  uint16_t loaded_bias[2][9] = {};
  uint16_t wiener[2][14][4] = {};
  struct Kept {
    int64_t re = 0, im = 0;
    int64_t ant_re[4] = {0, 0, 0, 0};
    int64_t ant_im[4] = {0, 0, 0, 0};
  };
  std::vector<Kept> kept;  // layer-0 units of the last rs symbol in the page's phase
  bool kept_valid = false;
  int kept_tag = 0, kept_slot = 0, kept_sym = 0, kept_epoch = 0;
  int kept_eh = 0;  // estimate exponent of the kept symbol

  void reset();
  void coef(int addr, uint32_t data);  // finterp part of the coefficient window
  void tcoef(int addr, uint32_t data);  // tinterp part
  Entry estimate(const Job& job, int rs_index, const Page& p0, const Page* p1);
  static std::vector<int> entry_list(const Job& job, int l);
  TiOut interpolate(const Job& job, int l, const std::vector<const Entry*>& entries);
  int bias_scale(int kernel, int cls, int ng, int l) const;
};

struct EqBeat {
  uint64_t data = 0;
  uint32_t user = 0;
  bool last = false;
};

std::vector<EqBeat> equalize(const Job& job, int sym, bool last, const Page* page, bool failed,
                             const TiOut* ti, bool isrs);
int eq_mean_sinr(int64_t sum, int64_t count);

// fi_ingress: derotation, slip and insert, clip count and power
class Ingress {
 public:
  uint32_t phase = 0;
  uint32_t word = 0;
  uint32_t out_index = 0;
  uint16_t slips = 0;
  uint16_t inserts = 0;
  uint16_t clip_count[4] = {0, 0, 0, 0};
  int log2win = 10;
  uint64_t pwr_sum[4] = {0, 0, 0, 0};
  uint32_t pwr[4] = {0, 0, 0, 0};
  uint32_t pwr_fill = 0;
  uint64_t pwr_windows = 0;

  // held commands, compared with the target index of each input sample
  bool nco_pending = false;
  uint32_t nco_index = 0;
  uint32_t nco_word = 0;
  bool slip_pending = false;
  bool slip_insert = false;
  uint32_t slip_index = 0;

  // output indices that leave while flush is high, from first up to restart, as the test saw them
  struct Quiet {
    uint32_t first;
    uint32_t restart;
  };
  std::vector<Quiet> quiet;
  std::size_t quiet_flushes = 0;  // flushes of the list that have happened
  bool restart_next = false;

  Vector last;
  std::vector<Vector> out;

  static void rotator(uint32_t p, int32_t& cs, int32_t& sn);
  static Cplx16 rotate(Cplx16 x, int32_t cs, int32_t sn);

  void reset(int window);
  void flush(bool restart_now);
  void nco_now(uint32_t w) { word = w; }
  void nco_at(uint32_t index, uint32_t w);
  void slip_at(uint32_t index, bool insert);
  // one input vector of raw lane words
  void input(const uint32_t raw[4]);
  // end of a run: a flush whose first vector after it has not come still clears the counts
  void finish();

 private:
  void emit(Vector v);
  void restart_measurement();
};


struct TlEvent {
  uint32_t start = 0;
  int cp = 0;
  int log2 = 8;
  int scs = 1;
  int sym = 0;
  int slot = 0;
  uint32_t ramp = 0;
  uint32_t cpe = 0;
  int backoff = 0;
  int n_prb = 0;
  int slip = 0;
  int epoch = 0;
};

struct TopConfig {
  int scs = 1;
  int log2 = 8;
  int n_prb = 17;
  int backoff = 0;
  uint32_t carrier_step = 0;
  uint32_t nco_word = 0;
  int log2win = 10;
  int loop_en = 0;
  uint32_t afc_gain = 0;
  uint32_t tim_gain = 0;
  int cpml_win = 8;
  uint32_t gate = 0xe666;
  int clip_thr = 0;
};

struct Estimate {
  int sym = 0;
  int slot = 0;
  int time = 0;
  uint32_t cfo = 0;
  uint32_t metric = 0;
  bool gate = false;
  int drift = 0;
  int64_t gamma_re = 0;
  int64_t gamma_im = 0;
  int event = 0;
  int epoch = 0;
  bool late = false;  // its region began before fi_cpml could sample it
};

// fi_cpml drift tracker and the fi_loops state
class Front {
 public:
  struct EventRec {
    int sym, slot, s;
    uint32_t fp;
    int64_t h;  // length-weighted sum of Fp - Fr over the earlier symbols of the slot
    int c;
  };
  struct SlotRec {
    int slot;
    uint32_t fs, ts, fr;
    int scs;
  };
  TopConfig cfg;
  uint32_t base = 0;
  uint32_t f = 0, i_acc = 0, t = 0, r_acc = 0;
  int s = 0;
  uint32_t fn = 0, fn_next = 0;
  bool fn_next_valid = false;
  uint32_t tref = 0, a_acc = 0, c_acc = 0, c_end = 0;
  int32_t dp = 0;
  int c_prev = 0;
  bool acquired = false;
  uint32_t issued = 0;
  bool nco_pending = false;
  uint32_t conv_word = 0;  // NCO word issued at the first event of a new numerology
  bool conv_pending = false;
  int prev_log2 = -1, prev_scs = -1;
  std::vector<EventRec> table;
  std::vector<SlotRec> slots;
  int drops[3] = {0, 0, 0};  // estimates, pilot CFO, first-path timing
  int late = 0;              // late estimates discarded at the input
  std::vector<std::vector<uint32_t>> loops_records;  // FI_REC_LOOPS words 1 to 7, then the slot
  int pos = 0;
  int32_t sco = 0;
  int slips_total = 0, inserts_total = 0;
  int epoch = 0;  // placement epoch, 2 bits

  // pilot cfo errors against the span mean and against the later symbol alone, and estimates of an
  // earlier placement that found a record of their symbol, for the tests to see their case happen
  struct PilotError {
    int slot, first, sym;
    int64_t error, error_later;
  };
  std::vector<PilotError> pilot_errors;
  int stale = 0, stale_gated = 0;

  void reset(const TopConfig& c);
  void flush();
  void place();
  TlEvent next_event(bool first_event, uint32_t start, int sym, int slot);
  void apply(const Estimate& est);
  void apply_pilot(int32_t cfo, int first, int sym, int slot, int in_epoch);
  void apply_fpt(int32_t timing, int sym, int slot, int in_epoch);
  uint32_t span_mean(const EventRec& r1, const EventRec& r2) const;
  const EventRec* find(int sym, int slot) const;
  const SlotRec* find_slot(int slot) const;
  void dropped(int kind);
  int drift(const Estimate& est, int command);
  int32_t rounded_f() const;
  static int64_t shift_term(int64_t e, int sh);
  static uint32_t rescale(int32_t v, int k);
};

Estimate cpml_estimate(const std::vector<Vector>& out, const TlEvent& e, int w, uint32_t rho,
                       uint32_t gate);

// fi_search: mixer, half-band cascade, pss correlator and the peak list
class Search {
 public:
  struct Window {
    uint32_t metric = 0;
    int nid2 = 0;
    int hyp = 0;
    uint32_t index = 0;
  };
  int log2n = 8, scs = 1, stages = 0;
  uint32_t mix = 0, phase = 0;
  int32_t cos_t[128], sin_t[128];
  int rep_re[3][256], rep_im[3][256];
  int block = 16, pairs = 2;
  int32_t rot_c[5][4], rot_s[5][4];
  int64_t rep_energy[3];
  Cplx16 hb[4][4][11];
  uint64_t hb_count[4];
  std::vector<Cplx16> hist[4];
  uint64_t decimated = 0, first_e = 0;
  int windows_left = 0;
  bool active = false, done = false;
  std::vector<Window> metrics;
  std::vector<Window> peaks;

  void reset(int log2, int scs_code, uint32_t mix_word);
  void start(int window);
  void input(const Vector& v);
  uint64_t peak_word(int rank) const;

 private:
  void correlate(uint32_t index);
  void finish();
};

struct SsbResult {
  int nid1 = 0;
  int ssb_index = 0;
  int hf = 0;
  int hf_known = 0;
  int common = 0;
  uint64_t sss_metric = 0, sss_energy = 0, score = 0, s_noise = 0, g_sum = 0;
  std::vector<EqBeat> beats;
  uint32_t record[8] = {};
};

SsbResult ssb_job(const Job& job, const Page* pages[4]);

int cp_of(int scs, int sym);
std::vector<TlEvent> timeline_open_loop(const TopConfig& cfg, uint32_t place_index, int place_sym,
                                        int place_slot, uint32_t end_index);

// what one fi_ls work item hands fi_loops: pilot cfo, first-path timing or both in one cycle
struct PilotInput {
  int sym = 0;
  int first = 0;
  int slot = 0;
  int epoch = 0;
  bool cfo_valid = false;
  int32_t cfo = 0;
  bool fpt_valid = false;
  int32_t fpt = 0;
};

// firmware step at a vector count: a flush, the base word that fi_loops issues when a flush
// ends, a pause of the samples, a TL_POS read, the take of a pending placement, a TL_STOP, an
// arm of a new FFT size, or a GO of PLACE_CMD
struct FwAction {
  int at = 0;
  bool flush = false;
  bool stop = false;
  bool arm = false;
  int log2 = 0;  // FFT size of the armed set
  bool base_word = false;
  bool pause = false;
  bool read = false;
  bool take = false;
  bool exact = false;  // read with the samples paused, so symbol and slot are known
  int eq_beats = 0;    // m_eq beats that had left the block by then
  uint32_t index = 0;
  int sym = 0;
  int slot = 0;
  bool quiet = false;
  uint32_t quiet_first = 0;
  uint32_t restart = 0;
};

struct Packet {
  int job = 0;
  int tag = 0;
  int sym = 0;
  int page = -1;
  std::vector<EqBeat> beats;
};

// transaction-level model of the block for open-loop tests
class Top {
 public:
  TopConfig cfg;
  bool place_valid = true;
  int fw_at = 0;  // input vectors before the NCO load and the placement
  bool fw_nco = false;
  uint32_t place_index = 0;
  int place_sym = 0;
  int place_slot = 0;
  std::vector<Job> jobs;
  std::vector<std::pair<int, uint32_t>> coefs;
  Ingress ingress;
  Chest chest;
  std::vector<TlEvent> events;
  std::vector<uint32_t> announced;  // sv_index when each event became due
  std::vector<Page> pages;
  std::vector<std::vector<Entry>> entries;
  std::vector<Packet> packets;
  std::vector<SsbResult> ssb;  // one per ssb job, in job order
  std::vector<Estimate> estimates;
  Front front;
  Search search;
  int search_at = -1;  // output vectors seen when the search starts
  int search_window = 0;
  uint32_t ssb_mix = 0;
  std::set<std::pair<int, int>> dropped;  // (slot, symbol) pages the ring dropped
  std::map<int, TopConfig> cfg_at_slot;   // active set from symbol 0 of a slot on
  std::vector<int> unfit;                 // tags retired before they started
  std::vector<int> job_log2, job_scs;     // active numerology at commit
  std::vector<int> ssb_tag;
  std::vector<FwAction> actions;  // in vector order
  std::vector<uint32_t> in_index;  // target index of every input vector
  std::vector<PilotInput> pilots;  // in fi_ls order
  // (output vectors, kind) as the block took them: 0 estimate, 1 pilot work item, 3 an estimate
  // that came with a pilot work item
  std::vector<std::pair<int, int>> seen;
  int order_error = 0;
  int ambiguous = 0;
  int unordered = 0;  // pilot inputs with a loop enabled and no order given
  int stale_pages = 0;  // pages of an earlier placement that started after the latest one

  // TL_POS reads and takes of a pending placement, checked once the packets are known
  struct Probe {
    bool take = false;
    int reuse = -1;      // epoch that the pending placement reuses, -1 with none pending
    bool known = false;  // an event of that epoch still had vectors to come
    uint32_t at = 0;     // vectors out
    int eq_beats = 0;
    bool exact = false;
    bool shown = false;  // an event has been announced since reset or flush
    uint32_t pos = 0;    // TL_POS as the model has it
  };
  std::vector<Probe> probes;
  std::vector<std::pair<uint32_t, uint32_t>> tl_reads;  // expected TL_POS and its mask
  int early_takes = 0;  // taken while work of the reused epoch was still in the block
  int late_takes = 0;   // taken into the past at a read while the samples ran
  int untaken = 0;      // still pending when the run ended
  int pace = 20;        // fastest mean pace of the samples, tenths of a cycle a vector
  int refused = 0;      // placements refused 16 N or more in the past (ERR_STATUS.PLACE_PAST)
  int late_estimates = 0;
  int late_unsure = 0;  // estimates whose lateness or arrival depends on cycles the model lacks

  void reset();
  void add_job(const uint32_t w[24], int tag);
  int front_clip_thr(int slot) const;
  void run(int vectors);
};

}  // namespace fim

#endif
