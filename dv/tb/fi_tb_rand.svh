// descriptor rules that a negative descriptor can break, one at a time
localparam int RULE_NONE = 0;
localparam int RULE_TYPE = 1;
localparam int RULE_RESERVED = 2;
localparam int RULE_RS_EMPTY = 3;
localparam int RULE_DATA_EMPTY = 4;
localparam int RULE_TRS_DATA = 5;
localparam int RULE_PAIRS = 6;
localparam int RULE_ESTIMATES = 7;
localparam int RULE_DATA_ROOM = 8;
localparam int RULE_SSB_FIRST = 9;
localparam int RULE_HOLD_EMPTY = 10;
localparam int RULE_SPACING = 11;
localparam int RULE_NGROUP = 12;
localparam int RULE_FCC_SPACING = 13;
localparam int RULE_GSTEP = 14;
localparam int RULE_SPAN = 15;
localparam int RULE_NODATA_GROUP = 16;
localparam int RULE_KIND_PATTERN = 17;
localparam int RULE_TRS_GROUPS = 18;
localparam int RULE_RANK = 19;
localparam int RULE_KIND_RANK = 20;
localparam int RULE_LAYER_GROUP = 21;
localparam int RULE_LAYER_NODATA = 22;
localparam int RULE_LAYER_FCC = 23;
localparam int RULE_LAYER_TCC = 24;
localparam int RULE_LAYER_SAME = 25;
localparam int RULE_LAYER_UNUSED = 26;
localparam int RULE_PRB_EMPTY = 27;
localparam int RULE_PRB_END = 28;
localparam int RULE_BUNDLE = 29;
localparam int RULE_EQMODE = 30;
localparam int RULE_KERNEL = 31;
localparam int RULE_TMODE = 32;
localparam int RULE_SCALE = 33;
localparam int RULE_KSSB = 34;
localparam int RULE_NID2 = 35;
localparam int RULE_NID1 = 36;
localparam int RULE_LAST = 36;

// refusal cause of a broken rule, by the table of refusal causes
function automatic int rule_cause(int rule);
  if (rule == RULE_NONE) return CAUSE_NONE;
  if (rule == RULE_TYPE) return CAUSE_TYPE;
  if (rule <= RULE_HOLD_EMPTY) return CAUSE_SYMBOLS;
  if (rule <= RULE_TRS_GROUPS) return CAUSE_PATTERN;
  if (rule <= RULE_LAYER_UNUSED) return CAUSE_PORTS;
  if (rule <= RULE_PRB_END) return CAUSE_PRB;
  if (rule == RULE_BUNDLE) return CAUSE_BUNDLE;
  if (rule <= RULE_TMODE) return CAUSE_MODE;
  if (rule == RULE_SCALE) return CAUSE_SCALE;
  return CAUSE_SSB;
endfunction

// the rules of one layer below the rank, each unless it is the one broken
`define FI_LAYER_RULES(y, g, f, t, code) \
  (rank > y && rule != RULE_NGROUP && !(rule == RULE_LAYER_GROUP && bad_layer == y)) -> \
      g < ngroup; \
  (rule == RULE_LAYER_GROUP && bad_layer == y) -> g >= ngroup; \
  (rank > y && rule != RULE_NGROUP && \
   !(rule inside {RULE_LAYER_GROUP, RULE_LAYER_NODATA} && bad_layer == y)) -> \
      ((nodata >> g) & 1) == 1; \
  (rule == RULE_LAYER_NODATA && bad_layer == y) -> ((nodata >> g) & 1) == 0 && g < ngroup; \
  (rank > y && !(rule == RULE_LAYER_FCC && bad_layer == y)) -> (!f || fcc); \
  (rule == RULE_LAYER_FCC && bad_layer == y) -> f && !fcc; \
  (rank > y && !(rule == RULE_LAYER_TCC && bad_layer == y)) -> (!t || dbl); \
  (rule == RULE_LAYER_TCC && bad_layer == y) -> t && !dbl; \
  (rank <= y && !(rule == RULE_LAYER_UNUSED && bad_layer == y)) -> (g == 0 && !f && !t); \
  (rule == RULE_LAYER_UNUSED && bad_layer == y) -> (rank <= y && code != 0); \
  (rule inside {RULE_LAYER_GROUP, RULE_LAYER_NODATA, RULE_LAYER_FCC, RULE_LAYER_TCC} && \
   bad_layer == y) -> rank > y; \
  code == g + 4 * f + 8 * t;

// job descriptor with the commit rules of the register section as constraints
class fi_rand_desc;
  rand int jtype;
  rand int slot;
  rand int rule;

  // masks
  rand bit [13:0] est_mask;
  rand bit [13:0] rs_mask;
  rand bit [13:0] data_mask;
  rand bit [1:0] rs_high;
  rand bit [1:0] data_high;
  rand bit [13:0] pair_at;

  // pattern
  rand bit pat;
  rand int spacing;
  rand int offset;
  rand int gstep;
  rand int ngroup;
  rand bit dbl;
  rand bit fcc;
  rand int nodata;

  // ports
  rand int rank;
  rand int bad_layer;
  rand int group0, group1, group2, group3;
  rand bit fcc0, fcc1, fcc2, fcc3;
  rand bit tcc0, tcc1, tcc2, tcc3;
  rand int code0, code1, code2, code3;

  // allocation and modes
  rand int prb_start;
  rand int prb_count;
  rand int bundle;
  rand int pscale;
  rand int refoff;
  rand int eqmode;
  rand bit perre;
  rand int kernel;
  rand int tmode;
  rand bit tset;
  rand bit extrap;

  // ssb
  rand int ssb_first;
  rand int kssb;
  rand int nid2;
  rand bit lmax8;
  rand bit nid1v;
  rand int nid1;

  // sequence identity behind the c_init words
  rand int n_id;
  rand bit n_scid;

  // active carrier the PRB and SSB rules are checked against
  int n_prb = 273;
  bit [30:0] cinit[4][3];

  constraint c_rule {rule == RULE_NONE;}

  constraint c_ranges {
    jtype inside {[0 : 7]};
    slot inside {[0 : 65535]};
    pair_at inside {[0 : 11]};
    spacing inside {[0 : 7]};
    offset inside {[0 : 7]};
    gstep inside {[0 : 3]};
    ngroup inside {[0 : 3]};
    nodata inside {[0 : 7]};
    rank inside {[0 : 7]};
    bad_layer inside {[0 : 3]};
    group0 inside {[0 : 3]};
    group1 inside {[0 : 3]};
    group2 inside {[0 : 3]};
    group3 inside {[0 : 3]};
    prb_start inside {[0 : 511]};
    prb_count inside {[0 : 511]};
    bundle inside {[0 : 7]};
    pscale inside {[0 : 255]};
    refoff inside {[-4096 : 4095]};
    eqmode inside {[0 : 3]};
    kernel inside {[0 : 7]};
    tmode inside {[0 : 3]};
    ssb_first inside {[0 : 15]};
    kssb inside {[0 : 4095]};
    nid2 inside {[0 : 3]};
    nid1 inside {[0 : 511]};
    n_id inside {[0 : 1023]};
  }

  // job type
  constraint c_type {
    rule != RULE_TYPE -> jtype <= 4;
    rule == RULE_TYPE -> jtype >= 5;
  }

  // symbol masks
  constraint c_masks {
    jtype > 2 || rule != RULE_RESERVED -> rs_high == 0 && data_high == 0;
    rule == RULE_RESERVED -> jtype <= 2 && (rs_high != 0 || data_high != 0);

    jtype <= 2 && rule != RULE_PAIRS -> rs_mask == (dbl ? (est_mask | (est_mask << 14'd1)) : est_mask);
    rule == RULE_PAIRS -> jtype == 0 && dbl && rs_mask == (14'd7 << pair_at);
    dbl -> (est_mask & (est_mask << 14'd1)) == 0 && !est_mask[13];

    jtype <= 2 && rule != RULE_RS_EMPTY && rule != RULE_ESTIMATES && rule != RULE_PAIRS ->
        $countones(est_mask) >= 1 && $countones(est_mask) <= (dbl ? 2 : 4);
    rule == RULE_RS_EMPTY -> jtype <= 2 && est_mask == 0;
    rule == RULE_ESTIMATES -> jtype <= 2 && $countones(est_mask) > (dbl ? 2 : 4) &&
        $countones(est_mask) <= (dbl ? 4 : 7);

    jtype <= 1 && rule != RULE_DATA_EMPTY -> data_mask != 0;
    rule == RULE_DATA_EMPTY -> jtype <= 1 && data_mask == 0;
    jtype == 2 && rule != RULE_TRS_DATA -> data_mask == 0;
    rule == RULE_TRS_DATA -> jtype == 2 && data_mask != 0 && (data_mask & rs_mask) == 0;

    jtype <= 2 && rule != RULE_DATA_ROOM && (data_mask & rs_mask) != 0 ->
        $countones(nodata) * (pat ? 2 : 1) < spacing;
    rule == RULE_DATA_ROOM -> jtype <= 1 && (data_mask & rs_mask) != 0 &&
        $countones(nodata) * (pat ? 2 : 1) >= spacing;

    jtype == 3 && rule != RULE_SSB_FIRST -> ssb_first <= 10;
    rule == RULE_SSB_FIRST -> jtype == 3 && ssb_first > 10;
    jtype == 4 && rule != RULE_HOLD_EMPTY -> rs_mask != 0;
    rule == RULE_HOLD_EMPTY -> jtype == 4 && rs_mask == 0;
    jtype == 4 -> data_mask == 0;
    jtype == 3 -> est_mask == 0 && rs_mask == 0 && data_mask == 0;
  }

  // pattern word of PDSCH, PDCCH and TRS
  constraint c_pattern {
    jtype <= 2 && rule != RULE_SPACING -> spacing inside {2, 4, 6};
    rule == RULE_SPACING -> jtype <= 2 && !(spacing inside {2, 4, 6});
    jtype <= 2 && rule != RULE_NGROUP -> ngroup inside {[1 : 3]};
    rule == RULE_NGROUP -> jtype <= 2 && ngroup == 0;
    jtype <= 2 && rule != RULE_FCC_SPACING -> !(!pat && fcc && spacing == 4);
    rule == RULE_FCC_SPACING -> jtype == 0 && !pat && fcc && spacing == 4;
    jtype <= 2 && rule != RULE_GSTEP && ngroup > 1 -> gstep >= (pat ? 2 : 1);
    rule == RULE_GSTEP -> jtype == 0 && ngroup > 1 && gstep < (pat ? 2 : 1);
    jtype <= 2 && rule != RULE_SPAN -> offset + (ngroup - 1) * gstep + (pat ? 2 : 1) <= spacing;
    rule == RULE_SPAN -> jtype <= 2 && offset + (ngroup - 1) * gstep + (pat ? 2 : 1) > spacing;
    jtype <= 2 && rule != RULE_NODATA_GROUP -> (nodata >> ngroup) == 0;
    rule == RULE_NODATA_GROUP -> jtype == 0 && (nodata >> ngroup) != 0;
    jtype inside {1, 2} && rule != RULE_KIND_PATTERN -> !pat && !fcc && !dbl;
    rule == RULE_KIND_PATTERN -> jtype inside {1, 2} && (pat || fcc || dbl);
    jtype == 2 && rule != RULE_TRS_GROUPS -> ngroup == 1;
    rule == RULE_TRS_GROUPS -> jtype == 2 && ngroup != 1;
    jtype > 2 -> !pat && !fcc && !dbl && spacing == 0 && offset == 0 && gstep == 0 && ngroup == 0 &&
        nodata == 0;
  }

  // rank and layer map
  constraint c_ports {
    jtype <= 2 && rule != RULE_RANK -> rank inside {[1 : 4]};
    rule == RULE_RANK -> jtype == 0 && !(rank inside {[1 : 4]});
    jtype inside {1, 2} && rule != RULE_KIND_RANK -> rank == 1;
    rule == RULE_KIND_RANK -> jtype inside {1, 2} && rank inside {[2 : 4]};
    jtype > 2 -> rank == 0;
    `FI_LAYER_RULES(0, group0, fcc0, tcc0, code0)
    `FI_LAYER_RULES(1, group1, fcc1, tcc1, code1)
    `FI_LAYER_RULES(2, group2, fcc2, tcc2, code2)
    `FI_LAYER_RULES(3, group3, fcc3, tcc3, code3)
    rule != RULE_LAYER_SAME -> (rank > 1 -> code0 != code1) && (rank > 2 -> code0 != code2 &&
        code1 != code2) && (rank > 3 -> code0 != code3 && code1 != code3 && code2 != code3);
    rule == RULE_LAYER_SAME -> jtype == 0 && rank == 2 && code0 == code1;
  }

  // allocation, modes and scale
  constraint c_alloc {
    jtype <= 2 && rule != RULE_PRB_EMPTY -> prb_count >= 1;
    rule == RULE_PRB_EMPTY -> jtype <= 2 && prb_count == 0;
    jtype <= 2 && rule != RULE_PRB_END -> prb_start + prb_count <= n_prb;
    rule == RULE_PRB_END -> jtype <= 2 && prb_count >= 1 && prb_start + prb_count > n_prb;
    jtype <= 2 && rule != RULE_BUNDLE -> bundle <= 4;
    rule == RULE_BUNDLE -> jtype <= 2 && bundle >= 5;
    jtype <= 2 && rule != RULE_EQMODE -> eqmode <= 2;
    rule == RULE_EQMODE -> jtype <= 2 && eqmode == 3;
    jtype <= 2 && rule != RULE_KERNEL -> kernel <= 5;
    rule == RULE_KERNEL -> jtype <= 2 && kernel >= 6;
    jtype <= 2 && rule != RULE_TMODE -> tmode <= 2;
    rule == RULE_TMODE -> jtype <= 2 && tmode == 3;
    jtype <= 2 && rule != RULE_SCALE -> pscale >= 1;
    rule == RULE_SCALE -> jtype <= 2 && pscale == 0;
    refoff <= prb_start;
    jtype > 2 -> prb_start == 0 && prb_count == 0 && bundle == 0 && pscale == 0 && refoff == 0 &&
        eqmode == 0 && !perre && kernel == 0 && tmode == 0 && !tset && !extrap;
  }

  // ssb fields
  constraint c_ssb {
    jtype == 3 && rule != RULE_KSSB -> kssb + 240 <= 12 * n_prb;
    rule == RULE_KSSB -> jtype == 3 && kssb + 240 > 12 * n_prb;
    jtype == 3 && rule != RULE_NID2 -> nid2 <= 2;
    rule == RULE_NID2 -> jtype == 3 && nid2 == 3;
    jtype == 3 && rule != RULE_NID1 && nid1v -> nid1 <= 335;
    rule == RULE_NID1 -> jtype == 3 && nid1v && nid1 > 335;
    jtype != 3 -> ssb_first == 0 && kssb == 0 && nid2 == 0 && !lmax8 && !nid1v && nid1 == 0;
  }

  // usual values are weighted through selectors, because a dist would fight inline constraints
  rand int pick_scale;
  rand int pick_refoff;
  constraint c_usual {
    pick_scale inside {[0 : 7]};
    pick_refoff inside {[0 : 7]};
    jtype <= 2 && rule != RULE_SCALE && pick_scale < 4 -> pscale == 64;
    jtype <= 2 && rule != RULE_SCALE && pick_scale inside {[4 : 6]} -> pscale inside {[32 : 127]};
    pick_refoff < 4 -> refoff == 0;
    pick_refoff inside {[4 : 6]} -> refoff inside {[-300 : 0]};
  }

  function void post_randomize();
    for (int i = 0, l = 0; l < 14; l++) begin
      if (!rs_mask[l]) continue;
      for (int g = 0; g < 3; g++)
      if (i < 4) cinit[i][g] = 31'(fi_wave_pdsch_cinit(14 * (slot % 20), l, n_id, int'(n_scid), g));
      i++;
    end
  endfunction

  function fi_desc to_desc();
    fi_desc d = new;
    d.jtype = 3'(jtype);
    d.slot = 16'(slot);
    d.rs_mask = {2'b00, rs_mask};
    d.data_mask = {2'b00, data_mask};
    d.syms_extra = {data_high, 14'd0, rs_high, 14'd0};
    d.pat = pat;
    d.spacing = 3'(spacing);
    d.offset = 3'(offset);
    d.gstep = 2'(gstep);
    d.ngroup = 2'(ngroup);
    d.dbl = dbl;
    d.fcc = fcc;
    d.nodata = 3'(nodata);
    d.rank = 3'(rank);
    d.lmap[0] = 4'(code0);
    d.lmap[1] = 4'(code1);
    d.lmap[2] = 4'(code2);
    d.lmap[3] = 4'(code3);
    d.prb_start = 9'(prb_start);
    d.prb_count = 9'(prb_count);
    d.bundle = 3'(bundle);
    d.pscale = 8'(pscale);
    d.refoff = 13'(refoff);
    d.eqmode = 2'(eqmode);
    d.perre = perre;
    d.kernel = 3'(kernel);
    d.tmode = 2'(tmode);
    d.tset = tset;
    d.extrap = extrap;
    d.cinit = cinit;
    d.ssb_first = 4'(ssb_first);
    d.kssb = 12'(kssb);
    d.nid2 = 2'(nid2);
    d.lmax8 = lmax8;
    d.nid1v = nid1v;
    d.nid1 = 9'(nid1);
    return d;
  endfunction
endclass

// a descriptor that breaks exactly one rule
class fi_rand_bad extends fi_rand_desc;
  constraint c_rule {rule inside {[RULE_TYPE : RULE_LAST]};}
endclass

// one job of a random slot plan: when firmware commits it and what the waveform carries for it
localparam int COMMIT_EARLY = 0;
localparam int COMMIT_AHEAD = 1;
localparam int COMMIT_HELD = 2;

class fi_rand_job;
  rand int kind;
  rand int slot;
  rand int commit_at;
  rand int qm;

  // ssb burst of an SSB job
  rand int ssb_index;
  rand bit half_frame;
  rand int cell_nid1;

  fi_rand_desc desc;
  fi_desc committed;

  constraint c_kind {
    kind inside {[0 : 4]};
    slot inside {[0 : 15]};
    commit_at inside {COMMIT_EARLY, COMMIT_AHEAD, COMMIT_HELD};
    slot < 2 -> commit_at != COMMIT_AHEAD;
    commit_at == COMMIT_HELD -> kind inside {[0 : 2]};
    qm inside {2, 4, 6, 8};
    kind != 0 -> qm == 2;
    ssb_index inside {[0 : 7]};
    cell_nid1 inside {[0 : 335]};
  }

  function new();
    desc = new;
  endfunction
endclass

// channel and front-end scenario of a random test
localparam int CFO_NONE = 0;
localparam int CFO_SMALL = 1;
localparam int CFO_HALF = 2;
localparam int CFO_COARSE = 3;

class fi_rand_chan;
  rand int fading;
  rand int snr_db;
  rand int spread_ns;
  rand int doppler_hz;
  rand int cfo_kind;
  rand int cfo_offset_hz;
  rand bit cfo_negative;
  rand int coarse_steps;
  rand int sco_ppb;
  rand int delay_permille;
  rand bit clip;
  rand int clip_at;
  rand int clip_len;
  rand int clip_gain_db;
  rand int clip_thr;
  rand int loop_en;
  rand bit [31:0] carrier_step;

  // numerology the scenario is drawn for
  real scs_hz = 30000.0;
  int fft_log2 = 8;
  int span = 10000;

  real cfo_hz;
  real sco_ppm;
  real delay;
  bit [31:0] nco_word;

  constraint c_chan {
    fading inside {[0 : 2]};
    snr_db inside {[-5 : 35]};
    fading == 2 -> spread_ns inside {[0 : 300]};
    fading != 2 -> spread_ns == 0;
    fading == 2 -> doppler_hz inside {[0 : 975]};
    fading != 2 -> doppler_hz == 0;
  }

  // the half-subcarrier case sits just beside the ambiguity of the CP estimator
  constraint c_cfo {
    cfo_kind inside {[CFO_NONE : CFO_COARSE]};
    cfo_kind == CFO_NONE -> cfo_offset_hz == 0;
    cfo_kind == CFO_SMALL -> cfo_offset_hz inside {[0 : 3000]};
    cfo_kind == CFO_HALF -> cfo_offset_hz inside {[-600 : 600]};
    cfo_kind == CFO_COARSE -> cfo_offset_hz inside {[-2000 : 2000]};
    coarse_steps inside {[1 : 4]};
  }

  constraint c_timing {
    sco_ppb inside {[-80000 : 80000]};
    delay_permille inside {[0 : 3000]};
    loop_en inside {[0 : 3]};
  }

  constraint c_clip {
    clip_at inside {[0 : span - 1]};
    clip_len inside {[50 : 600]};
    clip_gain_db inside {[6 : 18]};
    clip -> clip_thr inside {[1 : 8]};
    !clip -> clip_thr == 0;
  }

  function void post_randomize();
    real fs = $itor(1 << fft_log2) * scs_hz;
    real hyp;
    case (cfo_kind)
      CFO_SMALL: cfo_hz = $itor(cfo_offset_hz);
      CFO_HALF: cfo_hz = 0.5 * scs_hz + $itor(cfo_offset_hz);
      CFO_COARSE: cfo_hz = $itor(coarse_steps) * 10000.0 + $itor(cfo_offset_hz);
      default: cfo_hz = 0.0;
    endcase
    if (cfo_negative) cfo_hz = -cfo_hz;
    sco_ppm = $itor(sco_ppb) / 1000.0;
    delay = $itor(delay_permille) / 1000.0;

    // firmware loads the nearest 10 kHz hypothesis of the search
    hyp = $itor($rtoi(cfo_hz / 10000.0 + (cfo_hz < 0 ? -0.5 : 0.5))) * 10000.0;
    nco_word = 32'($rtoi(hyp / fs * 4294967296.0));
  endfunction

  function string describe();
    return $sformatf(
        "fading %0d snr %0d dB spread %0d ns doppler %0d Hz cfo %.0f Hz (nco %08h) sco %.3f ppm delay %.3f loops %0d clip %0d",
        fading,
        snr_db,
        spread_ns,
        doppler_hz,
        cfo_hz,
        nco_word,
        sco_ppm,
        delay,
        loop_en,
        clip
    );
  endfunction
endclass
