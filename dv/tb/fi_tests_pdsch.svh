// m_eq against the model, packet by packet (one data symbol of one job)
class fi_eq_sb;
  int expected_beats = 0;
  int aborted = 0;

  function int total_expected();
    int n = fm_top_npackets();
    int total = 0;
    for (int k = 0; k < n; k++) total += fm_top_packet(k) >> 8;
    return total;
  endfunction

  // a tag is reused once its job has ended, so the packets of one tag are matched in order:
  // the model's in commit and symbol order, the block's in arrival order
  function void compare(fi_stream_mon mon);
    int n = fm_top_npackets();
    int expected[int][$];
    int taken[int];
    fi_beat pkt[$];
    for (int k = 0; k < n; k++) expected[fm_top_packet(k)&15].push_back(k);
    foreach (mon.beats[i]) begin
      pkt.push_back(mon.beats[i]);
      if (mon.beats[i].last) begin
        if (mon.beats[i].user[`FI_EQU_ABORT_LSB]) begin
          check_aborted(pkt);
        end else begin
          int tag = int'(pkt[0].user[21:18]);
          if (!taken.exists(tag)) taken[tag] = 0;
          if (!expected.exists(tag) || taken[tag] >= expected[tag].size())
            fi_log::error($sformatf(
                          "m_eq packet of tag %0d symbol %0d not expected", tag, pkt[0].user[3:0]));
          else check_packet(pkt, expected[tag][taken[tag]]);
          taken[tag]++;
        end
        pkt.delete();
      end
    end
    fi_log::check(pkt.size() == 0, $sformatf("%0d m_eq beats after the last TLAST", pkt.size()));
    foreach (expected[tag]) begin
      int got = taken.exists(tag) ? taken[tag] : 0;
      for (int k = got; k < expected[tag].size(); k++) begin
        int info = fm_top_packet(expected[tag][k]);
        fi_log::error($sformatf("tag %0d symbol %0d never left m_eq", tag, (info >> 4) & 15));
      end
    end
  endfunction

  // a packet cut by a flush: one closing beat with zero data and the tag of the packet
  function void check_aborted(fi_beat pkt[$]);
    fi_beat b = pkt[pkt.size()-1];
    aborted++;
    fi_log::check(b.data == 0, "aborted m_eq beat carries data");
    foreach (pkt[i]) begin
      fi_log::check(pkt[i].user[21:18] == b.user[21:18], "aborted packet mixes tags");
      if (i + 1 < pkt.size())
        fi_log::check(!pkt[i].user[`FI_EQU_ABORT_LSB], "two aborted beats in one packet");
    end
  endfunction

  function void check_packet(fi_beat pkt[$], int k);
    int tag = int'(pkt[0].user[21:18]);
    int sym = int'(pkt[0].user[3:0]);
    int info;
    int nbeats;
    int bad = 0;
    fi_log::check(((fm_top_packet(k) >> 4) & 15) == sym, $sformatf(
                  "tag %0d: symbol %0d left where the model expects symbol %0d",
                  tag,
                  sym,
                  (fm_top_packet(
                      k
                  ) >> 4) & 15
                  ));
    info   = fm_top_packet(k);
    nbeats = info >> 8;
    fi_log::check(pkt.size() == nbeats, $sformatf(
                  "tag %0d symbol %0d: %0d beats, model %0d", tag, sym, pkt.size(), nbeats));
    for (int b = 0; b < pkt.size() && b < nbeats; b++) begin
      longint data;
      int user;
      int last;
      fm_top_beat(k, b, data, user, last);
      if (pkt[b].data != 64'(data) || pkt[b].user != 32'(user) || pkt[b].last != 1'(last)) begin
        bad++;
        if (bad <= 4)
          fi_log::error($sformatf(
                        "tag %0d symbol %0d beat %0d: %016h %08h %0d, model %016h %08h %0d",
                        tag,
                        sym,
                        b,
                        pkt[b].data,
                        pkt[b].user,
                        pkt[b].last,
                        data,
                        user,
                        last
                        ));
      end
    end
    fi_log::check(bad == 0, $sformatf("tag %0d symbol %0d: %0d beats differ", tag, sym, bad));
  endfunction
endclass

class fi_ssb_burst;
  int slot  = 0;
  int first = 2;
  int sc0   = 0;
  int nid1  = 0;
  int nid2  = 0;
  int i_ssb = 0;
  int n_hf  = 0;
  int lmax  = 4;
endclass

// m_pbch and the SSB records against the model, one packet per SSB job
function automatic void compare_pbch(fi_stream_mon pbch, fi_stream_mon meas);
  fi_beat pkt[$];
  fi_record recs[$];
  int done = 0;
  int seen[int];
  fi_rec_check::take(meas, `FI_REC_SSB, recs);

  // a tag is reused once its job has ended, so packets and records of one tag go in order
  foreach (pbch.beats[i]) begin
    pkt.push_back(pbch.beats[i]);
    if (pbch.beats[i].last) begin
      int tag = int'(pkt[0].user[27:24]);
      int k = -1;
      int bad = 0;
      int n = 0;
      if (!seen.exists(tag)) seen[tag] = 0;
      for (int j = 0; j < fm_top_nssb(); j++) begin
        if (fm_top_ssb_tag(j) != tag) continue;
        if (n == seen[tag]) k = j;
        n++;
      end
      seen[tag]++;
      if (k < 0) begin
        fi_log::error($sformatf("m_pbch packet of tag %0d not expected", tag));
      end else begin
        fi_log::check(pkt.size() == 432, $sformatf("m_pbch packet of %0d beats", pkt.size()));
        for (int b = 0; b < pkt.size() && b < 432; b++) begin
          longint data;
          int user;
          int last;
          fm_top_pbch_beat(k, b, data, user, last);
          if (pkt[b].data != 64'(data) || pkt[b].user != 32'(user) || pkt[b].last != 1'(last)) begin
            bad++;
            if (bad <= 4)
              fi_log::error($sformatf(
                            "m_pbch tag %0d beat %0d: %016h %08h, model %016h %08h",
                            tag,
                            b,
                            pkt[b].data,
                            pkt[b].user,
                            data,
                            user
                            ));
          end
        end
        fi_log::check(bad == 0, $sformatf("m_pbch tag %0d: %0d beats differ", tag, bad));
        done++;
      end
      pkt.delete();
    end
  end
  fi_log::check(done == fm_top_nssb(), $sformatf(
                "%0d of %0d SSB jobs left m_pbch", done, fm_top_nssb()));
  for (int j = 0; j < fm_top_nssb(); j++) begin
    int found = 0;
    int earlier = 0;
    int n = 0;
    for (int m = 0; m < j; m++) if (fm_top_ssb_tag(m) == fm_top_ssb_tag(j)) earlier++;
    foreach (recs[i]) begin
      if (recs[i].tag() != fm_top_ssb_tag(j)) continue;
      n++;
      if (n != earlier + 1) continue;
      found++;
      for (int w = 0; w < 8; w++)
      fi_log::check(w < recs[i].word.size() && recs[i].word[w] == 32'(fm_top_ssb_record(j, w)),
                    $sformatf(
                    "SSB record of tag %0d word %0d: %08h, model %08h",
                    fm_top_ssb_tag(
                        j
                    ),
                    w,
                    w < recs[i].word.size() ? recs[i].word[w] : 0,
                    fm_top_ssb_record(
                        j, w
                    )
                    ));
    end
    fi_log::check(found == 1, $sformatf("%0d SSB records for tag %0d", found, fm_top_ssb_tag(j)));
  end
endfunction

// open-loop reception of PDSCH and PDCCH jobs at a small FFT size
class fi_test_pdsch extends fi_reg_test;
  fi_ssb_burst bursts[$];
  int log2 = 8;
  int scs = 1;
  int n_prb = 17;
  int nslots = 1;
  int backoff = 3;
  bit [31:0] carrier_step = 0;
  int lead = 600;
  real snr = 30.0;
  real level_db = 12.0;  // rms below full scale over the slots
  int fading = 1;
  real delay_spread = 0.0;
  real doppler = 0.0;
  int clip_start = -1;
  int clip_len = 0;
  real clip_gain_db = 0.0;
  int ready_pct = 70;
  real rx_pace = 0.0;
  int loop_en = 0;
  bit [31:0] loop_gain = {16'h1f01, 16'h0702};
  real cfo_hz = 0.0;
  real sco_ppm = 0.0;
  real delay = 0.0;
  bit [31:0] nco_word = 0;
  bit check_front = 0;
  bit check_settle = 1;
  int pwr_log2win = 10;
  bit [31:0] ssb_mix = 0;
  int place_sym = 0;
  int null_col = -1;
  bit late_flag[$];
  bit commit_first = 0;
  fi_desc jobs[$];
  int qm[$];
  fi_eq_sb sb;

  function new(vif_t vif, string name);
    super.new(vif, name);
    sb = new;
    configure();
  endfunction

  function fi_desc pdsch(int dmrs_type, int rank, bit two, bit [13:0] rs, int start, int count);
    fi_desc d = new;
    bit [13:0] all = two ? (rs | (rs << 1)) : rs;
    d.make_pdsch(dmrs_type, rank, two, rs, 14'h3fff & ~all, start, count);
    return d;
  endfunction

  // jobs and impairments of each named variant
  virtual function void configure();
    fi_desc d;
    case (name)
      "pdsch_r1": begin
        d = pdsch(1, 1, 0, 14'h0004, 0, 17);
        d.eqmode = `FI_EQ_MMSE;
        jobs.push_back(d);
        qm.push_back(8);
        snr = 300.0;
        fading = 0;
        ready_pct = 100;
      end
      "pdsch_r2_irc": begin
        d = pdsch(1, 2, 0, 14'h0004, 2, 12);
        d.kernel = `FI_KERN_CUBIC;
        jobs.push_back(d);
        qm.push_back(6);
      end
      "pdsch_r3_zf": begin
        d = pdsch(2, 3, 0, 14'h0008, 0, 17);
        d.eqmode = `FI_EQ_ZF;
        d.kernel = `FI_KERN_PARABOLIC;
        d.data_mask |= 16'h0008;
        jobs.push_back(d);
        qm.push_back(4);
      end
      "pdsch_r4_pair": begin
        d = pdsch(1, 4, 0, 14'h0004, 0, 17);
        d.kernel = `FI_KERN_SECOND;
        d.bundle = 3'd2;
        jobs.push_back(d);
        qm.push_back(6);
        snr = 35.0;
      end
      "pdsch_r4_perre": begin
        d = pdsch(2, 4, 0, 14'h0004, 1, 15);
        d.perre = 1;
        d.eqmode = `FI_EQ_MMSE;
        jobs.push_back(d);
        qm.push_back(8);
        snr = 35.0;
      end
      "pdsch_double": begin
        d = pdsch(1, 2, 1, 14'h0004, 0, 17);
        d.lmap[1] = 4'b1000;
        jobs.push_back(d);
        qm.push_back(4);
      end
      "pdsch_time": begin
        d = pdsch(1, 2, 0, 14'h0804, 0, 17);
        d.tmode = `FI_TIME_LINEAR;
        jobs.push_back(d);
        qm.push_back(6);
        d = pdsch(2, 1, 0, 14'h0204, 3, 9);
        d.tmode = `FI_TIME_LINEAR;
        d.extrap = 1;
        d.kernel = `FI_KERN_CUBIC;
        jobs.push_back(d);
        qm.push_back(4);
        fading = 2;
        delay_spread = 300.0;
      end
      "pdsch_carrier": begin
        d = pdsch(1, 2, 0, 14'h0004, 0, 17);
        jobs.push_back(d);
        qm.push_back(6);
        carrier_step = 32'h1357_9bdf;
      end
      "pdsch_15k": begin
        scs = 0;
        log2 = 9;
        n_prb = 30;
        d = pdsch(1, 2, 0, 14'h0004, 4, 20);
        d.bundle = 3'd1;
        jobs.push_back(d);
        qm.push_back(6);
      end
      "ssb_lmax4", "ssb_lmax8_hf1", "ssb_known": begin
        fi_ssb_burst b = new;
        log2 = 9;
        n_prb = 24;
        b.sc0 = rng.range(0, 12 * n_prb - 240);
        b.nid1 = rng.range(0, 335);
        b.nid2 = rng.range(0, 2);
        b.lmax = name == "ssb_lmax4" ? 4 : 8;
        b.i_ssb = rng.range(0, b.lmax - 1);
        b.n_hf = name == "ssb_lmax8_hf1" ? 1 : rng.range(0, 1);
        bursts.push_back(b);
        d = new;
        d.make_ssb(b.first, b.sc0, b.nid2, b.lmax == 8, name == "ssb_known", b.nid1);
        jobs.push_back(d);
        qm.push_back(2);
        snr = 8.0;
        ready_pct = 60;
      end
      "loops_cfo", "loops_timing", "cfo_half", "loops_carrier", "front_cfo", "front_timing",
      "front_carrier": begin
        nslots = 4;
        check_front = 1;
        for (int sl = 0; sl < nslots; sl++) begin
          d = pdsch(1, 1, 0, 14'h0004, 0, 17);
          d.eqmode = `FI_EQ_MMSE;
          d.slot = 16'(sl);
          jobs.push_back(d);
          qm.push_back(6);
          // the front_* variants send the same signal but commit no job
          late_flag.push_back(name.substr(0, 4) == "front");
        end
        snr = 25.0;
        fading = 0;
        if (name == "loops_cfo" || name == "front_cfo") begin
          loop_en = 1;
          cfo_hz  = 0.2 * 30000.0;
        end else if (name == "loops_timing" || name == "front_timing") begin
          loop_en = 3;
          delay   = 1.4;
          sco_ppm = 60.0;
          cfo_hz  = -1234.0;
        end else if (name == "loops_carrier" || name == "front_carrier") begin
          loop_en = 3;
          cfo_hz = 2500.0;
          carrier_step = 32'h2468_ace1;
        end else begin
          // just over half a subcarrier, with the 20 kHz search hypothesis loaded
          loop_en  = 1;
          cfo_hz   = 0.5 * 30000.0 + 400.0;
          nco_word = 32'd11184811;
        end
      end
      "rank_deficient_mmse", "rank_deficient_zf": begin
        d = pdsch(1, 2, 0, 14'h0004, 0, 17);
        d.eqmode = name == "rank_deficient_zf" ? `FI_EQ_ZF : `FI_EQ_MMSE_IRC;
        jobs.push_back(d);
        qm.push_back(4);
        fading   = 1;
        null_col = 1;
      end
      "deadlock_wiener": begin
        // rank 2 with four DMRS symbols and Wiener weights, a PDCCH queued behind it
        d = pdsch(1, 2, 0, 14'h0924, 0, 10);
        d.tmode = `FI_TIME_WIENER;
        jobs.push_back(d);
        qm.push_back(4);
        d = new;
        d.make_pdcch(14'h0007, 10, 6);
        jobs.push_back(d);
        qm.push_back(2);
        for (int l = 0; l < 14; l++)
        for (int pos = 0; pos < 4; pos++) begin
          coef_addr.push_back(2048 + 4 * l + pos);
          coef_data.push_back(256);
        end
      end
      "deadlock_two": begin
        // two jobs of four estimates each compete for six entries
        d = pdsch(1, 2, 0, 14'h0924, 0, 8);
        d.tmode = `FI_TIME_WIENER;
        d.tset = 1;
        jobs.push_back(d);
        qm.push_back(4);
        d = pdsch(2, 1, 0, 14'h0924, 8, 9);
        d.tmode = `FI_TIME_LINEAR;
        jobs.push_back(d);
        qm.push_back(4);
        for (int l = 0; l < 14; l++)
        for (int pos = 0; pos < 4; pos++) begin
          coef_addr.push_back(2048 + 64 + 4 * l + pos);
          coef_data.push_back(pos == 0 ? 700 : 108);
        end
      end
      "clip_burst": begin
        d = pdsch(1, 2, 0, 14'h0004, 0, 17);
        jobs.push_back(d);
        qm.push_back(6);
        clip_thr = 3;
        clip_start = lead + 1500;
        clip_len = 300;
        clip_gain_db = 16.0;
      end
      "clip_late": begin
        // At the real sample rate of N = 256 a clip in the window backoff of a symbol is
        // reported after its page is written.
        d = pdsch(1, 2, 0, 14'h0004, 0, 17);
        jobs.push_back(d);
        qm.push_back(6);
        clip_thr = 3;
        backoff = 16;
        clip_start = int'(symbol_start(0, 6)) - 12;
        clip_len = 10;
        clip_gain_db = 16.0;
        rx_pace = 44.5;
      end
      "sib1_coreset0": begin
        d = pdsch(1, 1, 0, 14'h0004, 4, 8);
        d.refoff = 13'd4;
        d.nodata = 3'b011;
        d.data_mask &= ~16'h0004;
        jobs.push_back(d);
        qm.push_back(2);
      end
      "pdcch_noise": begin
        d = new;
        d.make_pdcch(14'h0001, 0, 17);
        d.eqmode = `FI_EQ_MMSE;
        jobs.push_back(d);
        qm.push_back(2);
        snr = 3.0;
        fading = 2;
        delay_spread = 100.0;
      end
      "throughput_4096", "latency_dmrs3": begin
        log2 = 12;
        n_prb = 273;
        d = pdsch(1, 4, 0, name == "latency_dmrs3" ? 14'h0008 : 14'h0004, 0, 273);
        d.bundle = 3'd1;
        jobs.push_back(d);
        qm.push_back(8);
        ready_pct = 100;
        lead = 2000;
        snr = 30.0;
      end
      "pdsch_2048": begin
        log2 = 11;
        n_prb = 136;
        d = pdsch(2, 2, 0, 14'h0004, 40, 24);
        d.kernel = `FI_KERN_CUBIC;
        jobs.push_back(d);
        qm.push_back(6);
        lead = 1200;
      end
      "pdsch_4096": begin
        log2 = 12;
        n_prb = 273;
        d = pdsch(1, 1, 0, 14'h0004, 100, 48);
        jobs.push_back(d);
        qm.push_back(6);
        lead = 2000;
      end
      "trs_meas": begin
        nslots = 2;
        d = new;
        d.make_trs(14'h0110, 0, 17);
        d.offset = 3'd1;
        d.slot   = 1;
        jobs.push_back(d);
        qm.push_back(2);
        d = new;
        d.make_trs(14'h1200, 2, 12);
        d.slot = 1;
        jobs.push_back(d);
        qm.push_back(2);
        fading = 2;
        delay_spread = 300.0;
        cfo_hz = 700.0;
        snr = 20.0;
      end
      "pdsch_custom": begin
        // any single job from plusargs, for narrowing a disagreement down
        int v;
        int dmrs_type = 1, nrank = 1, start = 0, count = 17, rs = 4;
        if ($value$plusargs("log2=%d", v)) log2 = v;
        if ($value$plusargs("nprb=%d", v)) n_prb = v;
        if ($value$plusargs("type=%d", v)) dmrs_type = v;
        if ($value$plusargs("rank=%d", v)) nrank = v;
        if ($value$plusargs("start=%d", v)) start = v;
        if ($value$plusargs("count=%d", v)) count = v;
        if ($value$plusargs("rs=%h", v)) rs = v;
        if ($value$plusargs("snr=%d", v)) snr = $itor(v);
        if ($value$plusargs("fading=%d", v)) fading = v;
        d = pdsch(dmrs_type, nrank, 0, 14'(rs), start, count);
        if ($value$plusargs("eqmode=%d", v)) d.eqmode = 2'(v);
        if ($value$plusargs("kernel=%d", v)) d.kernel = 3'(v);
        if ($value$plusargs("bundle=%d", v)) d.bundle = 3'(v);
        if ($value$plusargs("tmode=%d", v)) d.tmode = 2'(v);
        if ($value$plusargs("perre=%d", v)) d.perre = 1'(v);
        jobs.push_back(d);
        qm.push_back(6);
        if ($value$plusargs("lead=%d", v)) lead = v;
      end
      "pdcch": begin
        d = new;
        d.make_pdcch(14'h0003, 2, 6);
        d.eqmode = `FI_EQ_MMSE;
        jobs.push_back(d);
        qm.push_back(2);
        snr = 10.0;
      end
      default: ;
    endcase
    foreach (jobs[j]) begin
      int i = 0;
      jobs[j].pscale = 8'd64;
      // one c_init per rs symbol and group, as TS 38.211 clause 7.4.1.1.1 builds it
      for (int l = 0; l < 14; l++) begin
        if (!jobs[j].rs_mask[l]) continue;
        for (int g = 0; g < 3; g++)
        if (i < 4)
          jobs[j].cinit[i][g] = 31'(fi_wave_pdsch_cinit(14 * int'(jobs[j].slot), l, 100 + j, 0, g));
        i++;
      end
    end
  endfunction

  virtual function void build_wave(output int len);
    fi_wave_clear();
    fi_wave_num(log2, scs, n_prb, nslots, 0);
    fi_wave_chan(fading, 4, 4, delay_spread, doppler, snr, cfo_hz, sco_ppm, delay, level_db,
                 int'(carrier_step), lead, int'(seed));
    foreach (bursts[i])
    fi_wave_ssb(bursts[i].slot, bursts[i].first, bursts[i].sc0, bursts[i].nid1, bursts[i].nid2,
                bursts[i].i_ssb, bursts[i].n_hf, bursts[i].lmax, int'(seed) + 40 + i);
    foreach (jobs[j]) begin
      fi_desc d = jobs[j];
      int lmap = 0;
      int occ;
      bit [13:0] first = d.first_symbols();
      if (!d.is_rs_job()) continue;
      for (int y = 0; y < 4; y++) lmap |= int'(d.lmap[y]) << (4 * y);
      occ = fi_wave_occ(
          int'(d.jtype),
          int'(d.slot),
          int'(first),
          int'(d.data_mask[13:0]),
          int'(d.pat),
          int'(d.spacing),
          int'(d.offset),
          int'(d.gstep),
          int'(d.ngroup),
          int'(d.dbl),
          int'(d.fcc),
          int'(d.nodata),
          int'(d.rank),
          lmap,
          int'(d.prb_start),
          int'(d.prb_count),
          int'($signed(
              d.refoff
          )),
          $itor(
              d.pscale
          ) / 64.0,
          qm[j],
          int'(seed) + j
      );
      // every rs symbol, second symbols of pairs included, carries its own c_init
      for (int i = 0, l = 0; l < 14; l++) begin
        if (!d.rs_mask[l]) continue;
        for (int g = 0; g < 3; g++) fi_wave_cinit(occ, l, g, i < 4 ? int'(d.cinit[i][g]) : 0);
        i++;
      end
    end
    if (null_col >= 0) fi_wave_null_col(null_col);
    build_extra();
    if (clip_start >= 0) fi_wave_clip(clip_start, clip_len, clip_gain_db);
    len = fi_wave_build();
  endfunction

  virtual function void build_extra();
  endfunction

  // jobs accepted by the block, in commit order, with the outcome their record must carry
  fi_desc acc_jobs[$];
  int acc_tags[$];
  int acc_outcome[$];
  int clip_thr = 0;
  int drop_count = 0;

  task automatic commit_job(fi_desc d, int want_cause, output int tag);
    bit [1:0] resp;
    int cause;
    fw.commit(d, resp, tag, cause);
    if (want_cause >= 0)
      fi_log::check(
          want_cause == CAUSE_NONE ? resp == RESP_OKAY : resp == RESP_SLVERR && cause == want_cause,
          $sformatf(
          "commit of %s: resp %0d cause %0d, expected cause %0d",
          d.describe(),
          resp,
          cause,
          want_cause
          ));
    if (resp == RESP_OKAY) begin
      acc_jobs.push_back(d);
      acc_tags.push_back(tag);
      acc_outcome.push_back(d.jtype == `FI_JOB_HOLD || want_cause < 0 ? -1 : OUT_DONE);
    end else begin
      tag = -1;
    end
  endtask

  task automatic setup_dut();
    bit [1:0] resp;
    start_clean();
    fw.wr(R_SH_NUMER, fw.numer(scs, log2, n_prb));
    fw.wr(R_SH_BACKOFF, 32'(backoff));
    fw.wr(R_SH_CARRIER_STEP, carrier_step);
    fw.wr(R_SH_LOOP_GAIN, loop_gain);
    fw.wr(R_SH_LOOP_EN, 32'(loop_en));
    fw.wr(R_SH_INGRESS, {11'd0, 5'(pwr_log2win), 4'd0, 12'(clip_thr)});
    fw.wr(R_SH_SSB_MIX, ssb_mix);
    fw.arm(resp);
    fi_log::check(resp == RESP_OKAY, "arm of the test configuration refused");
    fw.wr(R_NCO_LOAD, nco_word);
    load_coefficients();
    if (commit_first) commit_planned();
    fw.wr(R_PLACE_INDEX, 32'(symbol_start(0, place_sym)));
    fw.wr(R_PLACE_POS, 32'(place_sym));
    fw.wr(R_PLACE_CMD, 32'd1);
    if (!commit_first) commit_planned();
  endtask

  task automatic commit_planned();
    int tag;
    foreach (jobs[j])
      if (j >= late_flag.size() || !late_flag[j]) commit_job(jobs[j], CAUSE_NONE, tag);
  endtask

  // coefficient writes of the test, mirrored into the model
  int coef_addr[$];
  int coef_data[$];
  task automatic load_coefficients();
    foreach (coef_addr[i]) fw.wr(16'(R_COEF0 + 4 * coef_addr[i]), 32'(coef_data[i]));
  endtask

  // pages the block dropped, from its error records and the job records
  function void note_drops();
    foreach (env.meas.records[i]) begin
      fi_record r = env.meas.records[i];
      if (fi_rec_check::is_error(r, ERRREC_PAGE_DROP)) begin
        fm_top_drop(int'(r.word[1][15:0]), int'(r.word[1][19:16]));
        drop_count++;
      end
      if (r.rtype() == `FI_REC_JOB && r.word.size() == 3)
        for (int l = 0; l < 14; l++) if (r.word[2][16+l]) fm_top_drop(int'(r.word[1][15:0]), l);
    end
  endfunction

  virtual task automatic model_setup();
    fm_top_reset();
    fm_top_config(scs, log2, n_prb, backoff, int'(carrier_step), int'(nco_word), pwr_log2win);
    fm_top_loops(loop_en, int'(loop_gain[15:0]), int'(loop_gain[31:16]), 8, 32'he666);
    fm_top_clip_thr(clip_thr);
    fm_top_place(int'(symbol_start(0, place_sym)), place_sym, 0);
    foreach (coef_addr[i]) fm_top_coef(coef_addr[i], coef_data[i]);
    // no test drives the lanes faster than 2.9 cycles a beat on average
    fm_top_pace(29);
  endtask

  task automatic model_run(int len);
    model_setup();
    foreach (acc_jobs[j]) begin
      if (acc_jobs[j].jtype == `FI_JOB_HOLD) continue;
      for (int n = 0; n < 24; n++) fm_top_desc(n, int'(acc_jobs[j].word(n)));
      fm_top_commit(acc_tags[j]);
    end
    note_drops();
    fi_model_run(len);
  endtask

  // firmware steps taken while the samples flow
  bit actions_done;
  virtual task automatic actions();
  endtask

  // wait until lane 0 has delivered the given sample
  task automatic at_sample(longint index);
    while (env.rx.beat[0] < index) @(posedge vif.aclk);
  endtask

  // first sample of a symbol's cyclic prefix in the waveform
  function longint symbol_start(int slot, int sym);
    int cp = (1 << log2) / 128 * (sym == 0 || (!scs && sym == 7) ? (scs ? 11 : 10) : 9);
    return window_start(slot, sym) + backoff - cp;
  endfunction

  // first sample of a symbol's FFT window
  function longint window_start(int slot, int sym);
    int n = 1 << log2;
    int slot_len = n * 14 + n / 128 * (9 * 14 + (scs ? 2 : 2));
    longint start = lead + longint'(slot) * slot_len;
    for (int l = 0; l < sym; l++)
    start += n + n / 128 * (l == 0 || (!scs && l == 7) ? (scs ? 11 : 10) : 9);
    return start + n / 128 * (sym == 0 || (!scs && sym == 7) ? (scs ? 11 : 10) : 9) - backoff;
  endfunction

  // every job ends: the queue empties, then the streams settle
  task automatic drain();
    bit [31:0] q;
    int waited = 0;
    int limit = 60 * (1 << log2) * nslots + 400000;
    do begin
      env.cycles(500);
      waited += 500;
      fw.rd(R_QUEUE, q);
    end while (q[4:0] != 0 && waited < limit);
    fi_log::check(q[4:0] == 0, $sformatf("%0d jobs still queued after %0d cycles", q[4:0], waited));
    env.cycles(1000);
  endtask

  // log every new cp estimate as the registers show it, for comparison with the model
  task automatic poll_estimates();
    bit [31:0] pos, last_pos = 32'hffffffff, t, m, lane, last_lane = 0;
    bit [63:0] last_tm = 0;
    repeat (20000) begin
      fw.rd(R_CNT_LANE_ERR, lane);
      if (lane != last_lane) begin
        fi_log::info($sformatf(
                     "lane errors now %0d, lane beats %0d %0d %0d %0d",
                     lane,
                     env.rx.beat[0],
                     env.rx.beat[1],
                     env.rx.beat[2],
                     env.rx.beat[3]
                     ));
        last_lane = lane;
      end
      fw.rd(R_EST_POS, pos);
      fw.rd(R_EST_TIMING, t);
      fw.rd(R_EST_METRIC, m);
      if (pos != last_pos || {t, m} != last_tm) begin
        last_tm = {t, m};
        fi_log::info($sformatf(
                     "block estimate: slot %0d sym %0d time %0d cfo %04h metric %04h gate %0d drift %0d",
                     pos[31:16],
                     pos[3:0],
                     t[7:0],
                     t[31:16],
                     m[15:0],
                     m[16],
                     m[18:17]
                     ));
        last_pos = pos;
      end
      if (actions_done && env.rx.beat[0] >= env.rx.wave_len) break;
    end
  endtask

  // front-end registers once the samples have stopped
  task automatic compare_front();
    bit [15:0] addr[8] = '{
        R_AFC_WORD,
        R_NCO_PHASE,
        R_SLIP_COUNT,
        R_TIM_ERR,
        R_EST_POS,
        R_EST_TIMING,
        R_EST_METRIC,
        R_CPML_SCO
    };
    bit [31:0] mask[8] = '{
        32'hffffffff,
        32'hffffffff,
        32'hffffffff,
        32'h0000ffff,
        32'hffff000f,
        32'hffff00ff,
        32'h0007ffff,
        32'h0000ffff
    };
    string label[8] = '{
        "AFC_WORD",
        "NCO_PHASE",
        "SLIP_COUNT",
        "TIM_ERR",
        "EST_POS",
        "EST_TIMING",
        "EST_METRIC",
        "CPML_SCO"
    };
    fi_record recs[$];
    bit [31:0] v;
    expect_reg(R_CNT_LANE_ERR, 0, 32'hffffffff, "CNT_LANE_ERR");
    fw.rd(R_SV_INDEX, v);
    fi_log::check(v == 32'(fm_top_reg(8) - 1), $sformatf(
                  "SV_INDEX %0d after %0d vectors in the model", v, fm_top_reg(8)));
    for (int k = 0; k < 8; k++) expect_reg(addr[k], 32'(fm_top_reg(k)), mask[k], label[k]);
    expect_reg(R_ERR_STATUS, fm_top_refused() > 0 ? 32'd1 << ERR_PLACE_PAST : 32'd0,
               32'd1 << ERR_PLACE_PAST, "ERR_STATUS.PLACE_PAST");
    // loops records of the seven-word layout, slot by slot
    fi_rec_check::take(env.meas, `FI_REC_LOOPS, recs);
    fi_log::check(recs.size() == fm_top_nloops(), $sformatf(
                  "%0d LOOPS records, model %0d", recs.size(), fm_top_nloops()));
    foreach (recs[i]) begin
      fi_log::check(recs[i].word.size() == 8, $sformatf(
                    "LOOPS record %0d of %0d words", i, recs[i].word.size()));
      if (i >= fm_top_nloops() || recs[i].word.size() != 8) continue;
      for (int w = 1; w < 8; w++)
      fi_log::check(recs[i].word[w] == 32'(fm_top_loops_word(i, w)), $sformatf(
                    "LOOPS record %0d word %0d: %08h, model %08h",
                    i,
                    w,
                    recs[i].word[w],
                    fm_top_loops_word(
                        i, w
                    )
                    ));
    end
    if ($test$plusargs("debug_front"))
      for (int k = 0; k < fm_top_nest(); k++)
        fi_log::info($sformatf(
                     "model estimate %0d: slot %0d sym %0d time %0d cfo %04h metric %04h gate %0d",
                     k,
                     fm_top_est(
                         k, 1
                     ),
                     fm_top_est(
                         k, 0
                     ),
                     fm_top_est(
                         k, 2
                     ),
                     fm_top_est(
                         k, 3
                     ),
                     fm_top_est(
                         k, 4
                     ),
                     fm_top_est(
                         k, 5
                     )
                     ));
  endtask

  // the model itself must have settled on the offset of the waveform, which a random channel
  // does not promise
  function void check_settling();
    real afc_hz;
    real scs_hz = scs ? 30000.0 : 15000.0;
    int word;
    if (!(loop_en & 1)) return;
    word   = fm_top_reg(0);
    afc_hz = $itor(word) / 4294967296.0 * $itor(1 << log2) * scs_hz;
    fi_log::check(afc_hz - cfo_hz < 0.02 * 30000.0 && cfo_hz - afc_hz < 0.02 * 30000.0, $sformatf(
                  "model AFC at %.0f Hz for an offset of %.0f Hz", afc_hz, cfo_hz));
  endfunction

  // index of each accepted job among the jobs given to the model (HOLD jobs are not)
  function int model_index(int j);
    int k = 0;
    for (int i = 0; i < j; i++) if (acc_jobs[i].jtype != `FI_JOB_HOLD) k++;
    return k;
  endfunction

  // m_meas records against the model. A JOB record is matched by tag, type and slot, in commit
  // order among equal ones. Any other record of a tag belongs to the job whose JOB record is the
  // tag's next one on m_meas, or, where JOB records of that tag were dropped, to one of the jobs
  // between the tag's JOB records around it. The block decides which records were dropped.
  fi_record arrived[$];
  int job_of_rec[int];
  int rec_of_job[int];
  int meas_drops = 0;
  int missing = 0;

  task automatic take_arrived();
    bit [31:0] v;
    arrived = env.meas.arrived;
    fw.rd(R_CNT_MEAS_DROP, v);
    meas_drops = int'(v);
    job_of_rec.delete();
    rec_of_job.delete();
    foreach (arrived[i]) begin
      fi_record r = arrived[i];
      if (r.rtype() != `FI_REC_JOB || r.word.size() != 3) continue;
      foreach (acc_jobs[j]) begin
        if (rec_of_job.exists(j) || acc_tags[j] != r.tag() ||
            int'(r.word[0][18:16]) != int'(acc_jobs[j].jtype) ||
            int'(r.word[1][15:0]) != int'(acc_jobs[j].slot))
          continue;
        rec_of_job[j] = i;
        job_of_rec[i] = j;
        break;
      end
    end
  endtask

  // jobs of the record's tag after the job of the tag's previous JOB record, up to and including
  // the job of its next one, in commit order
  function void candidates(int i, ref int out[$]);
    int t = arrived[i].tag();
    int lo = -1;
    int hi = acc_jobs.size() - 1;
    for (int p = i - 1; p >= 0; p--)
      if (job_of_rec.exists(p) && arrived[p].tag() == t) begin
        lo = job_of_rec[p];
        break;
      end
    for (int p = i + 1; p < arrived.size(); p++)
      if (job_of_rec.exists(p) && arrived[p].tag() == t) begin
        hi = job_of_rec[p];
        break;
      end
    for (int j = lo + 1; j <= hi; j++) if (acc_tags[j] == t) out.push_back(j);
  endfunction

  function string describe_candidates(int cands[$]);
    string text = "";
    foreach (cands[c])
      text = {text, $sformatf(" %0d (type %0d slot %0d)", cands[c], acc_jobs[cands[c]].jtype,
                              acc_jobs[cands[c]].slot)};
    return cands.size() ? text : " none";
  endfunction

  // an expected record that did not arrive, allowed only as one of the block's dropped records
  function void expect_missing(string what);
    missing++;
    if (meas_drops == 0) fi_log::error(what);
  endfunction

  function void check_missing();
    fi_log::check(missing <= meas_drops, $sformatf(
                  "%0d expected records missing with CNT_MEAS_DROP %0d", missing, meas_drops));
  endfunction

  // one RS record per estimate of every job; the entry field is the block's own choice and is
  // not compared
  task automatic check_rs_records();
    fi_record recs[$];
    bit used[int][int];
    take_arrived();
    missing = 0;
    fi_rec_check::take(env.meas, `FI_REC_RS, recs);
    if ($test$plusargs("debug_rs"))
      foreach (acc_jobs[j])
        for (int i = 0; i < fm_top_nest_of(model_index(j)); i++)
          fi_log::info($sformatf(
                       "model RS record %08h %08h %08h %08h %08h %08h",
                       fm_top_rs_record(
                           model_index(j), i, 0
                       ),
                       fm_top_rs_record(
                           model_index(j), i, 1
                       ),
                       fm_top_rs_record(
                           model_index(j), i, 2
                       ),
                       fm_top_rs_record(
                           model_index(j), i, 3
                       ),
                       fm_top_rs_record(
                           model_index(j), i, 4
                       ),
                       fm_top_rs_record(
                           model_index(j), i, 5
                       )
                       ));
    foreach (arrived[r]) begin
      fi_record rec = arrived[r];
      int cands[$];
      int found_job = -1;
      int found_est = -1;
      bit ended = 0;
      if (rec.rtype() != `FI_REC_RS) continue;
      if (rec.word.size() != 6) begin
        fi_log::error($sformatf("RS record of %0d words", rec.word.size()));
        continue;
      end
      candidates(r, cands);
      foreach (cands[c]) begin
        int j = cands[c];
        int k = model_index(j);
        if (found_job >= 0) break;
        if (acc_jobs[j].jtype > `FI_JOB_TRS) continue;
        if (acc_outcome[j] != OUT_DONE) begin
          if (int'(acc_jobs[j].slot) == int'(rec.word[1][15:0])) ended = 1;
          continue;
        end
        for (int i = 0; i < fm_top_nest_of(k) && found_job < 0; i++) begin
          if (used.exists(j) && used[j].exists(i)) continue;
          if (fm_top_rs_record(k, i, 0) == -1 || rec.word[0] != 32'(fm_top_rs_record(k, i, 0)) ||
              rec.word[1][15:0] != 16'(fm_top_rs_record(k, i, 1)))
            continue;
          found_job = j;
          found_est = i;
        end
      end
      if ($test$plusargs("debug_rs"))
        fi_log::info($sformatf(
                     "RS record %08h %08h %08h %08h %08h %08h",
                     rec.word[0],
                     rec.word[1],
                     rec.word[2],
                     rec.word[3],
                     rec.word[4],
                     rec.word[5]
                     ));
      // records of jobs that a flush or a retirement ended may or may not have left
      if (found_job < 0) begin
        if (!ended)
          fi_log::error($sformatf(
                        "RS record %08h %08h in cycle %0d not expected of the jobs of its tag:%s",
                        rec.word[0],
                        rec.word[1],
                        rec.cycle,
                        describe_candidates(
                            cands
                        )
                        ));
        continue;
      end
      used[found_job][found_est] = 1;
      for (int w = 1; w < 6; w++) begin
        bit [31:0] mask = w == 1 ? 32'h0000ffff : 32'hffffffff;
        int k = model_index(found_job);
        fi_log::check((rec.word[w] & mask) == (32'(fm_top_rs_record(k, found_est, w)) & mask),
                      $sformatf(
                      "RS record of tag %0d symbol %0d word %0d: %08h, model %08h",
                      acc_tags[found_job],
                      rec.word[0][19:16],
                      w,
                      rec.word[w],
                      fm_top_rs_record(
                          k, found_est, w
                      )
                      ));
      end
    end
    foreach (acc_jobs[j]) begin
      int k = model_index(j);
      if (acc_jobs[j].jtype > `FI_JOB_TRS || acc_outcome[j] != OUT_DONE) continue;
      for (int i = 0; i < fm_top_nest_of(k); i++)
        if (fm_top_rs_record(k, i, 0) != -1 && !(used.exists(j) && used[j].exists(i)))
          expect_missing($sformatf("no RS record for tag %0d estimate %0d", acc_tags[j], i));
    end
  endtask

  // one status record per accepted job with the outcome it must have; for jobs that ran, the
  // failed and dropped symbols and the EQ record
  task automatic check_job_records();
    fi_record recs[$];
    bit eq_used[int];
    take_arrived();
    records(`FI_REC_JOB, recs, 100);
    foreach (acc_tags[j]) begin
      int t = acc_tags[j];
      int k = model_index(j);
      fi_record r;
      bit modeled = acc_jobs[j].jtype != `FI_JOB_HOLD;
      if (!rec_of_job.exists(j)) begin
        expect_missing($sformatf("no job record for tag %0d (type %0d slot %0d)", t, acc_jobs[j].jtype,
                                 acc_jobs[j].slot));
        continue;
      end
      r = arrived[rec_of_job[j]];
      fi_log::check(acc_outcome[j] < 0 || int'(r.word[0][23:20]) == acc_outcome[j], $sformatf(
                    "job record of tag %0d: %08h, expected type %0d outcome %0d",
                    t,
                    r.word[0],
                    acc_jobs[j].jtype,
                    acc_outcome[j]
                    ));
      if (modeled && acc_outcome[j] == OUT_DONE && acc_jobs[j].jtype != `FI_JOB_SSB)
        fi_log::check(int'(r.word[1][19:16]) == fm_top_job_summary(k, 0
                      ) && int'(r.word[1][23:20]) == fm_top_job_summary(k, 1
                      ) && int'(r.word[2][13:0]) == fm_top_job_summary(k, 2
                      ) && int'(r.word[2][29:16]) == fm_top_job_summary(k, 3), $sformatf(
                      "JOB record of tag %0d: %08h %08h, model failed %0d/%0d mask %04h dropped %04h",
                      t,
                      r.word[1],
                      r.word[2],
                      fm_top_job_summary(
                          k, 0
                      ),
                      fm_top_job_summary(
                          k, 1
                      ),
                      fm_top_job_summary(
                          k, 2
                      ),
                      fm_top_job_summary(
                          k, 3
                      )
                      ));
    end
    foreach (arrived[i])
      if (arrived[i].rtype() == `FI_REC_JOB && !job_of_rec.exists(i))
        fi_log::error($sformatf(
                      "job record %08h %08h matches no accepted job", arrived[i].word[0],
                      arrived[i].word.size() > 1 ? arrived[i].word[1] : 0));

    // EQ records: the first candidate whose model record it equals, else the first that expects one
    foreach (arrived[i]) begin
      fi_record e = arrived[i];
      int cands[$];
      int pick = -1;
      bit ended = 0;
      if (e.rtype() != `FI_REC_EQ) continue;
      candidates(i, cands);
      foreach (cands[c]) begin
        int j = cands[c];
        if (!(acc_jobs[j].jtype inside {`FI_JOB_PDSCH, `FI_JOB_PDCCH})) continue;
        if (acc_outcome[j] != OUT_DONE) ended = 1;
        if (eq_used.exists(j) || !expects_eq(j)) continue;
        if (pick < 0) pick = j;
        if (eq_equal(e, j)) begin
          pick = j;
          break;
        end
      end
      if (pick < 0) begin
        if (!ended)
          fi_log::error($sformatf(
                        "EQ record of tag %0d in cycle %0d not expected of the jobs of its tag:%s",
                        e.tag(),
                        e.cycle,
                        describe_candidates(
                            cands
                        )
                        ));
        continue;
      end
      eq_used[pick] = 1;
      fi_log::check(e.word.size() == 5, $sformatf("EQ record of tag %0d with %0d words", e.tag(),
                                                  e.word.size()));
      if (e.word.size() == 5)
        for (int w = 1; w < 5; w++)
        fi_log::check((w < 4 ? e.word[w] : {16'd0, e.word[w][15:0]}) == 32'(fm_top_eq_summary(
                      model_index(pick), w - 1)), $sformatf(
                      "EQ record of tag %0d word %0d: %08h, model %08h",
                      e.tag(),
                      w,
                      e.word[w],
                      fm_top_eq_summary(
                          model_index(pick), w - 1
                      )
                      ));
    end
    foreach (acc_jobs[j])
      if (expects_eq(j) && !eq_used.exists(j))
        expect_missing($sformatf("no EQ record of five words for tag %0d", acc_tags[j]));
    check_missing();
  endtask

  function bit expects_eq(int j);
    return acc_jobs[j].jtype inside {`FI_JOB_PDSCH, `FI_JOB_PDCCH} && acc_outcome[j] == OUT_DONE &&
        fm_top_eq_summary(model_index(j), 0) > 0;
  endfunction

  function bit eq_equal(fi_record e, int j);
    if (e.word.size() != 5) return 0;
    for (int w = 1; w < 5; w++)
      if ((w < 4 ? e.word[w] : {16'd0, e.word[w][15:0]}) != 32'(fm_top_eq_summary(model_index(j), w - 1)))
        return 0;
    return 1;
  endfunction

  task run();
    int len;
    bit expect_output = 0;
    build_wave(len);
    env.rx.wave_len = len;
    env.eq.ready_pct = ready_pct;
    env.pbch.ready_pct = ready_pct;
    env.rx.mark_beat = window_start(nslots, 0) + backoff - (1 << log2) / 128 * (scs ? 11 : 10) - 1;
    setup_dut();
    actions_done = 0;
    fork
      begin
        actions();
        actions_done = 1;
      end
    join_none
    if ($test$plusargs("debug_front")) begin
      fork
        poll_estimates();
      join_none
    end
    if (name == "throughput_4096" || name == "latency_dmrs3") begin
      fork
        watch_first_rs();
      join_none
    end
    if (rx_pace > 0.0) env.rx.pace = rx_pace;
    env.rx.run_to(len, (int'(rx_pace) + 20) * len + 10000);
    wait (actions_done);
    drain();
    model_run(len);
    take_arrived();
    fi_log::info($sformatf(
                 "%0d samples, %0d pages, %0d m_eq beats, %0d SSB jobs, %0d drops",
                 len,
                 fm_top_npages(),
                 sb.total_expected(),
                 fm_top_nssb(),
                 drop_count
                 ));
    foreach (acc_jobs[j])
      if (acc_jobs[j].jtype inside {`FI_JOB_PDSCH, `FI_JOB_PDCCH, `FI_JOB_SSB}) expect_output = 1;
    fi_log::check(sb.total_expected() > 0 || fm_top_nssb() > 0 || !expect_output,
                  "the model expects no output");
    // upstream results first, so that their errors are printed before the m_eq flood
    if (check_front) compare_front();
    if (check_front && check_settle) check_settling();
    check_rs_records();
    compare_pbch(env.pbch, env.meas);
    sb.compare(env.eq);
    check_job_records();
    if (name == "throughput_4096" || name == "latency_dmrs3") measure_latency();
    check_record_order();
    check_more();
  endtask

  virtual task automatic check_more();
  endtask

  // A job's RS, EQ and SSB records leave before its JOB record, and its tag is reused only once
  // that record is taken, so every such record must fit one of the jobs that its tag can name
  // at that point: a data job for EQ, an SSB job for SSB, an RS job of the record's slot for RS.
  function void check_record_order();
    foreach (arrived[i]) begin
      fi_record r = arrived[i];
      int cands[$];
      bit fits = 0;
      if (!(r.rtype() inside {`FI_REC_RS, `FI_REC_EQ, `FI_REC_SSB})) continue;
      candidates(i, cands);
      foreach (cands[c]) begin
        int j = cands[c];
        case (r.rtype())
          `FI_REC_RS:
          fits |= acc_jobs[j].jtype inside {`FI_JOB_PDSCH, `FI_JOB_PDCCH, `FI_JOB_TRS} &&
              r.word.size() > 1 && r.word[1][15:0] == acc_jobs[j].slot;
          `FI_REC_EQ: fits |= acc_jobs[j].jtype inside {`FI_JOB_PDSCH, `FI_JOB_PDCCH};
          default: fits |= acc_jobs[j].jtype == `FI_JOB_SSB;
        endcase
      end
      fi_log::check(fits, $sformatf(
                    "record type %02h of tag %0d left in cycle %0d where the tag can name only the jobs%s",
                    r.rtype(),
                    r.tag(),
                    r.cycle,
                    describe_candidates(
                        cands
                    )
                    ));
    end
  endfunction

  // internal events of the first RS symbol of the first job
  longint rs_end_cycle = -1;
  longint rs_written_cycle = -1;
  longint ls_taken_cycle = -1;
  longint entry_done_cycle = -1;
  longint eq_taken_cycle = -1;

  task automatic watch_first_rs();
    int rs_sym = 0;
    int page_sym[int];
    longint rs_end;
    while (rs_sym < 13 && !jobs[0].rs_mask[rs_sym]) rs_sym++;
    rs_end = window_start(int'(jobs[0].slot), rs_sym) + (1 << log2);
    forever begin
      longint now;
      @(posedge vif.aclk);
      now = longint'(vif.cycle);
      if (rs_end_cycle < 0 && env.rx.beat[0] >= rs_end) rs_end_cycle = now;
      if (vif.page_start_valid) page_sym[int'(vif.page_start_page)] = int'(vif.page_start_sym);
      if (rs_written_cycle < 0 && vif.page_written_valid) begin
        int page = int'(vif.page_written_page);
        if (page_sym.exists(page) && page_sym[page] == rs_sym) rs_written_cycle = now;
      end
      if (ls_taken_cycle < 0 && vif.ls_wi_taken) ls_taken_cycle = now;
      if (entry_done_cycle < 0 && vif.ls_done_valid) entry_done_cycle = now;
      if (eq_taken_cycle < 0 && vif.eq_wi_taken) eq_taken_cycle = now;
    end
  endtask

  // last m_eq beat against the last sample of the slot, 120 us is 43,200 cycles
  task automatic measure_latency();
    int n = env.eq.beats.size();
    longint first = n ? longint'(env.eq.beats[0].cycle) : 0;
    longint last = n ? longint'(env.eq.beats[n-1].cycle) : 0;
    longint cycles = last - env.rx.mark_cycle;
    longint span = last - first + 1;
    longint idle_between = 0;
    longint idle_inside = 0;
    real us = $itor(cycles) * 2.778e-3;
    real duty = n ? 100.0 * $itor(n) / $itor(span) : 0.0;
    bit seen;
    for (int i = 1; i < n; i++) begin
      longint gap = longint'(env.eq.beats[i].cycle) - longint'(env.eq.beats[i-1].cycle) - 1;
      if (env.eq.beats[i-1].last) idle_between += gap;
      else idle_inside += gap;
    end
    seen = rs_end_cycle >= 0 && rs_written_cycle >= 0 && ls_taken_cycle >= 0 && entry_done_cycle >= 0;
    seen = seen && eq_taken_cycle >= 0 && n > 0;
    fi_log::check(seen, "an event of the latency breakdown was not seen");
    fi_log::info($sformatf(
                 "latency breakdown after the RS window end: page written %0d, LS start %0d, entry complete %0d, first EQ work %0d, first m_eq beat %0d, slot end %0d",
                 rs_written_cycle - rs_end_cycle,
                 ls_taken_cycle - rs_end_cycle,
                 entry_done_cycle - rs_end_cycle,
                 eq_taken_cycle - rs_end_cycle,
                 first - rs_end_cycle,
                 env.rx.mark_cycle - rs_end_cycle
                 ));
    fi_log::info($sformatf(
                 "m_eq from first to last beat: %0d beats in %0d cycles (duty %.2f%%), idle %0d cycles between symbols and %0d inside them",
                 n,
                 span,
                 duty,
                 idle_between,
                 idle_inside
                 ));
    fi_log::info($sformatf("latency %0d cycles (%.1f us) after the slot's last sample", cycles, us
                 ));
    fi_log::check(env.rx.blocked_cycles == 0, $sformatf(
                  "s_rx held off for %0d lane cycles", env.rx.blocked_cycles));
    // the symbol-3 case misses the bound by design (DR2), so it records its figure only
    if (name == "throughput_4096")
      fi_log::check(cycles <= 43200, $sformatf("latency %.1f us over 120 us", us));
    else
      fi_log::info($sformatf("latency %.1f us against 120 us, a known miss", us));
  endtask
endclass

// acquisition as firmware runs it: search, coarse NCO, placement on the peak, SSB job
class fi_test_acq extends fi_test_pdsch;
  int start_at = 300;
  int window;
  int fw_at;
  int ssb_tag;
  int place;
  bit [31:0] mix;
  fi_desc ssb_desc;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    int hyp = rng.range(1, 7);
    int sc0 = rng.range(0, 12 * 24 - 240);
    int nid1 = rng.range(0, 335);
    int nid2 = rng.range(0, 2);
    log2 = 9;
    n_prb = 24;
    nslots = 3;
    snr = 6.0;
    fading = 1;
    cfo_hz = $itor(hyp - 4) * 10000.0 + 300.0;
    for (int sl = 0; sl < 3; sl += 2) begin
      fi_ssb_burst b = new;
      b.slot  = sl;
      b.sc0   = sc0;
      b.nid1  = nid1;
      b.nid2  = nid2;
      b.lmax  = 8;
      b.i_ssb = sl + 1;
      bursts.push_back(b);
    end
  endfunction

  function int slot_len();
    return (1 << log2) * 14 + (1 << log2) / 128 * (9 * 14 + 2);
  endfunction

  // decimated samples searched, one slot and a margin
  virtual function int search_window();
    return (slot_len() + 3000) / (1 << (log2 - 8));
  endfunction

  // search, best peak, coarse NCO, placement on the second burst and its SSB job
  task automatic acquire();
    int r = 1 << (log2 - 8);
    real fs = $itor(1 << log2) * 30000.0;
    real word_real;
    int hyp;
    int cause;
    int waited = 0;
    bit [31:0] v;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [1:0] resp;
    window = search_window();
    word_real = $itor(bursts[0].sc0 + 120 - 6 * n_prb) * 30000.0 / fs * 4294967296.0;
    mix = 32'(longint'(word_real));

    start_clean();
    fw.wr(R_SH_NUMER, fw.numer(scs, log2, n_prb));
    fw.wr(R_SH_SSB_MIX, mix);
    if (loop_en != 0) begin
      fw.wr(R_SH_LOOP_GAIN, loop_gain);
      fw.wr(R_SH_LOOP_EN, 32'(loop_en));
    end
    fw.arm(resp);
    fi_log::check(resp == RESP_OKAY, "arm refused");
    fw.wr(R_SRCH_WINDOW, 32'(window));

    // the correlator takes one decimated sample in 44 cycles (88 at 15 kHz)
    env.rx.pace = (scs ? 11264.0 : 22528.0) / $itor(1 << log2) + 0.5;
    env.rx.run_to(start_at);
    env.cycles(50);
    fw.wr(R_CTRL, 32'd2);
    fw_at = start_at + window * r + 64;
    env.rx.run_to(fw_at, 40 * fw_at);
    do begin
      env.cycles(200);
      fw.rd(R_SRCH_STATUS, v);
      waited += 200;
    end while (!v[1] && waited < 100000);
    fi_log::check(v[1], "search did not finish");

    // firmware acts on the best peak
    fw.rd(R_PEAK0_LO, lo);
    fw.rd(R_PEAK0_LO + 4, hi);
    fi_log::check(hi[6], "no valid peak");
    hyp = int'(hi[5:2]) - 4;
    word_real = $itor(hyp) * 10000.0 / fs * 4294967296.0;
    nco_word = 32'(longint'(word_real));
    fw.wr(R_NCO_LOAD, nco_word);
    place = int'(lo) - (1 << log2) / 128 * 9 + 2 * slot_len();
    fw.wr(R_PLACE_INDEX, 32'(place));
    fw.wr(R_PLACE_POS, {16'd2, 12'd0, 4'(bursts[1].first)});
    fw.wr(R_PLACE_CMD, 32'd1);
    ssb_desc = new;
    ssb_desc.make_ssb(bursts[1].first, bursts[1].sc0, int'(hi[1:0]), 1, 0, 0);
    ssb_desc.slot = 16'd2;
    fw.commit(ssb_desc, resp, ssb_tag, cause);
    fi_log::check(resp == RESP_OKAY, $sformatf("SSB commit refused, cause %0d", cause));
    acc_jobs.push_back(ssb_desc);
    acc_tags.push_back(ssb_tag);
    acc_outcome.push_back(OUT_DONE);
  endtask

  // the model follows the same firmware steps
  task automatic model_acq(int len);
    fm_top_reset();
    fm_top_config(scs, log2, n_prb, 0, 0, int'(nco_word), 10);
    if (loop_en != 0)
      fm_top_loops(loop_en, int'(loop_gain[15:0]), int'(loop_gain[31:16]), 8, 32'he666);
    fm_top_search(start_at, window, int'(mix));
    fm_top_fw_at(fw_at, 1);
    fm_top_place(place, bursts[1].first, 2);
    foreach (acc_jobs[j]) begin
      for (int n = 0; n < 24; n++) fm_top_desc(n, int'(acc_jobs[j].word(n)));
      fm_top_commit(acc_tags[j]);
    end
    fi_model_run(len);
  endtask

  // samples after the placement, at the full rate
  virtual task automatic traffic(int len);
    int waited = 0;
    env.rx.pace = 2.9;
    env.rx.run_to(len, 20 * len);
    while (env.pbch.beats.size() < 432 && waited < 200000) begin
      env.cycles(200);
      waited += 200;
    end
    env.cycles(2000);
  endtask

  task automatic check_acq();
    fi_record recs[$];
    for (int k = 0; k < 8; k++) begin
      expect_reg(16'(R_PEAK0_LO + 8 * k), 32'(fm_top_peak(k, 0)), 32'hffffffff, $sformatf(
                 "PEAK%0d_LO", k));
      expect_reg(16'(R_PEAK0_LO + 8 * k + 4), 32'(fm_top_peak(k, 1)), 32'hffffffff, $sformatf(
                 "PEAK%0d_HI", k));
    end
    fi_log::check((int'(fm_top_peak(0, 1)) & 3) == bursts[0].nid2,
                  "model peak has the wrong N_ID2");
    compare_pbch(env.pbch, env.meas);
    fi_log::check(fm_top_nssb() == 1 && (fm_top_ssb_record(0, 0) >> 16 & 511) == bursts[1].nid1,
                  "model did not find the cell");
    fi_rec_check::take(env.meas, `FI_REC_SEARCH, recs);
    fi_log::check(
        recs.size() == 1 && recs[0].word.size() >= 3 && recs[0].word[1] == 32'(fm_top_peak(0, 0
        )) && recs[0].word[2] == 32'(fm_top_peak(0, 1)),
        "SEARCH record does not carry the best peak");
  endtask

  task run();
    int len;
    build_wave(len);
    env.rx.wave_len = len;
    env.pbch.ready_pct = 80;
    acquire();
    traffic(len);
    model_acq(len);
    check_acq();
  endtask
endclass

// acquisition, then a PDSCH job on the acquired timeline with the cell identity from the SSB
class fi_test_acq_pdsch extends fi_test_acq;
  localparam int PdschSlot = 4;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_desc d;
    super.configure();
    nslots = PdschSlot + 1;
    snr = 25.0;
    d = pdsch(1, 2, 0, 14'h0004, 2, 20);
    d.slot = 16'(PdschSlot);
    d.pscale = 8'd64;
    set_cinit(d, 3 * bursts[0].nid1 + bursts[0].nid2);
    jobs.push_back(d);
    qm.push_back(6);
  endfunction

  function void set_cinit(fi_desc d, int n_id);
    int i = 0;
    for (int l = 0; l < 14; l++) begin
      if (!d.rs_mask[l]) continue;
      for (int g = 0; g < 3; g++)
      if (i < 4) d.cinit[i][g] = 31'(fi_wave_pdsch_cinit(14 * int'(d.slot), l, n_id, 0, g));
      i++;
    end
  endfunction

  // firmware waits for the SSB record and schedules the PDSCH with the cell it names
  task automatic schedule();
    fi_desc d;
    int waited = 0;
    int n_id = -1;
    int tag;
    int cause;
    bit [1:0] resp;
    bit [31:0] pos;
    while (n_id < 0 && waited < 400000) begin
      foreach (env.meas.records[i]) begin
        fi_record r = env.meas.records[i];
        if (r.rtype() == `FI_REC_SSB && r.tag() == ssb_tag)
          n_id = 3 * int'(r.word[0][24:16]) + int'(r.word[0][26:25]);
      end
      env.cycles(100);
      waited += 100;
    end
    fi_log::check(n_id >= 0, "no SSB record before the PDSCH slot");
    if (n_id < 0) return;
    fi_log::check(n_id == 3 * bursts[0].nid1 + bursts[0].nid2, $sformatf(
                  "SSB record names cell %0d", n_id));
    d = jobs[0].copy();
    set_cinit(d, n_id);
    fw.rd(R_TL_POS, pos);
    fi_log::info($sformatf("PDSCH committed at slot %0d symbol %0d", pos[31:16], pos[3:0]));
    commit_job(d, CAUSE_NONE, tag);
  endtask

  virtual task automatic traffic(int len);
    env.rx.pace = 2.9;
    fork
      env.rx.run_to(len, 20 * len);
      schedule();
    join
    drain();
  endtask

  task run();
    super.run();
    fi_log::info($sformatf("%0d m_eq beats expected", sb.total_expected()));
    fi_log::check(sb.total_expected() > 0, "the model expects no m_eq output");
    check_rs_records();
    sb.compare(env.eq);
    check_job_records();
  endtask
endclass

// acquisition, the SSB job and a small rank-1 PDSCH job with both loops closed, so that every
// unit takes part in one short run
class fi_test_gate_smoke extends fi_test_acq_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_desc d;
    super.configure();
    loop_en = 3;
    d = pdsch(1, 1, 0, 14'h0004, 2, 12);
    d.slot = 16'(PdschSlot);
    d.eqmode = `FI_EQ_MMSE;
    d.pscale = 8'd64;
    set_cinit(d, 3 * bursts[0].nid1 + bursts[0].nid2);
    jobs[0] = d;
  endfunction

  // the search ends 1,000 samples after the PSS of the first burst
  virtual function int search_window();
    return (window_start(0, bursts[0].first) + 1000 - start_at) / (1 << (log2 - 8));
  endfunction

  task run();
    super.run();
    compare_front();
    fi_log::info($sformatf("%0d CP estimates, %0d LOOPS records, AFC word %08h", fm_top_nest(),
                           fm_top_nloops(), fm_top_reg(0)));
    fi_log::check(fm_top_nest() > 0 && fm_top_nloops() > 0, "the model saw no loop activity");
  endtask
endclass

// both loops on CP estimates, pilot CFO and first-path timing of TRS jobs, with the order in
// which fi_loops took estimates and pilot inputs read from the status bits
class fi_test_fusion extends fi_test_pdsch;
  longint accept[$];
  longint left[$];
  int seen_vector[$];
  int seen_kind[$];
  real step_cfo = 0.0;
  real step_delay = 0.0;
  int step_slot = -1;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    bit [13:0] trs = 14'h0444;
    int trs_slots;
    nslots = name == "loops_fading" ? 14 : 8;
    check_front = 1;
    loop_en = 3;
    loop_gain = {16'h0701, 16'h0702};
    case (name)
      "loops_step_trs": begin
        // the acquisition falls between the events of symbols 5 and 6, inside the span of the
        // first pilot CFO, because the first estimate is that of symbol 3
        nslots = 4;
        trs = 14'h0110;
        loop_en = 1;
        place_sym = 3;
      end
      "loops_replace": nslots = 7;
      default: ;
    endcase
    trs_slots = name == "loops_replace" ? 3 : nslots;
    for (int sl = 0; sl < nslots; sl++) begin
      fi_desc d;
      if (sl < trs_slots) begin
        d = new;
        d.make_trs(trs, 0, 17);
        d.slot = 16'(sl);
        jobs.push_back(d);
        qm.push_back(2);
        late_flag.push_back(0);
      end
      // a PDSCH that is never committed fills the other symbols, so that their CP estimates are
      // gated
      if (name == "loops_step_trs" || name == "loops_replace") begin
        d = pdsch(1, 1, 0, 14'h0004, 0, 17);
        if (sl < trs_slots) d.data_mask &= ~{2'b00, trs};
        d.slot = 16'(sl);
        jobs.push_back(d);
        qm.push_back(4);
        late_flag.push_back(1);
      end
    end
    if (name == "loops_step_trs") begin
      snr = 20.0;
      fading = 1;
      cfo_hz = 0.2 * 30000.0;
    end else if (name == "loops_fading") begin
      snr = 0.0;
      fading = 2;
      delay_spread = 300.0;
      doppler = 100.0;
      cfo_hz = 2000.0;
      delay = 1.2;
    end else begin
      snr = 20.0;
      fading = 1;
      cfo_hz = 1500.0;
      delay = 1.3;
    end
    super.configure();
  endfunction

  function int count_kind(int kind);
    int n = 0;
    foreach (seen_kind[i]) if (seen_kind[i] == kind) n++;
    return n;
  endfunction

  task automatic record_beats();
    forever begin
      @(posedge vif.aclk);
      if (vif.aresetn && vif.rx_tvalid[0] && vif.rx_tready[0]) accept.push_back(longint'(vif.cycle));
      if (vif.aresetn && vif.sv_valid) left.push_back(longint'(vif.cycle));
    end
  endtask

  // vectors that had left fi_ingress by the cycle of a pulse. An input of fi_loops waits for an
  // event whose trigger vector left in that cycle or earlier, and a vector is on sv about ten
  // cycles after s_rx took it, so the count of taken beats would misorder them.
  function int vectors_left(longint pulse);
    int lo = 0;
    int hi = left.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (left[mid] <= pulse) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // input vectors that fi_ingress had taken when a pulse came, two cycles before irq_event
  function int vectors_before(longint pulse);
    int lo = 0;
    int hi = accept.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (accept[mid] < pulse) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // every est_valid pulse and every fi_ls work item that pulses pil_cfo_valid, fpt_valid or both
  // (in one cycle): irq_event with only the EST and PILOT enables gives the cycle and the status
  // read at once the kind. Only the bits read are cleared, so that a pulse of the other kind
  // raises irq_event again.
  task automatic observe();
    bit [31:0] mask = (32'd1 << EVT_EST) | (32'd1 << EVT_PILOT);
    bit [31:0] v;
    fw.wr(R_EVT_STATUS, mask);
    fw.wr(R_EVT_ENABLE, mask);
    forever begin
      longint pulse;
      int vector;
      while (!vif.irq_event) @(posedge vif.aclk);
      pulse = longint'(vif.cycle) - 2;
      fw.rd(R_EVT_STATUS, v);
      v &= mask;
      fw.wr(R_EVT_STATUS, v);
      vector = vectors_left(pulse);
      if (v[EVT_EST]) begin
        seen_vector.push_back(vector);
        seen_kind.push_back(v[EVT_PILOT] ? 3 : 0);
      end
      if (v[EVT_PILOT]) begin
        seen_vector.push_back(vector);
        seen_kind.push_back(1);
      end
      repeat (3) @(posedge vif.aclk);
    end
  endtask

  virtual function void build_extra();
    if (step_slot >= 0) fi_wave_step(lead + step_slot * slot_length(), step_cfo, step_delay);
  endfunction

  function int slot_length();
    return (1 << log2) * 14 + (1 << log2) / 128 * (9 * 14 + 2);
  endfunction

  virtual task automatic model_setup();
    super.model_setup();
    if (replace_vector >= 0) fm_top_place_at(replace_vector, replace_index, 6, 3);
    foreach (seen_vector[i]) fm_top_seen(seen_vector[i], seen_kind[i]);
  endtask

  // loops_replace: in the middle of the body of (slot 3, symbol 6) the timeline is placed again
  // with that symbol a quarter of an FFT length after the start of (3, 7). Its lead point has
  // passed, so the new records of (3, 6) and (3, 7) exist when the estimates of the old ones
  // arrive.
  int replace_vector = -1;
  int replace_index;
  task automatic actions();
    bit [31:0] slips;
    if (name != "loops_replace") return;
    at_sample(symbol_start(3, 6) + (1 << log2) / 128 * 9 + (1 << log2) / 2);
    fw.rd(R_SLIP_COUNT, slips);
    replace_index = int'(symbol_start(3, 7)) + (1 << log2) / 4 - int'(slips[15:0]) +
        int'(slips[31:16]);
    fw.wr(R_PLACE_INDEX, 32'(replace_index));
    fw.wr(R_PLACE_POS, {16'd3, 16'd6});
    fw.wr(R_PLACE_CMD, 32'd1);
    replace_vector = vectors_before(longint'(vif.cycle));
    fi_log::info($sformatf("placed again after %0d vectors, (3, 6) at index %0d", replace_vector,
                           replace_index));
  endtask

  // loops_step_trs: the first pilot CFO spans the step, so only the span mean leaves no error
  function void check_step();
    int k = -1;
    int error;
    int later;
    for (int i = 0; i < fm_top_npilot_errors() && k < 0; i++)
      if (fm_top_pilot_error(i, 0) == 0 && fm_top_pilot_error(i, 1) == 4 &&
          fm_top_pilot_error(i, 2) == 8)
        k = i;
    if (k < 0) begin
      fi_log::error("the frequency loop took no pilot CFO of symbols 4 and 8 of slot 0");
      return;
    end
    error = fm_top_pilot_error(k, 3);
    later = fm_top_pilot_error(k, 4);
    fi_log::info($sformatf(
                 "pilot CFO of slot 0: error %.4f SCS against the span mean, %.4f against symbol 8",
                 $itor(error) / 16777216.0, $itor(later) / 16777216.0));
    fi_log::check(error > -335544 && error < 335544, "pilot CFO error over 0.02 SCS at the true frequency");
    fi_log::check(later > 838861 || later < -838861,
                  "the frequency did not step inside the span of the first pilot CFO");
  endfunction

  // residual frequency of the loops slot by slot, over the second half of the run
  task automatic residual_cfo();
    fi_record recs[$];
    real scs_hz = scs ? 30000.0 : 15000.0;
    real worst = 0.0;
    real sum = 0.0;
    int count = 0;
    foreach (env.meas.records[i])
      if (env.meas.records[i].rtype() == `FI_REC_LOOPS) recs.push_back(env.meas.records[i]);
    foreach (recs[i]) begin
      real hz;
      real err;
      if (i < recs.size() / 2 || recs[i].word.size() < 3) continue;
      hz  = $itor($signed(recs[i].word[2])) / 16777216.0 * scs_hz;
      err = hz - cfo_hz;
      if (err < 0) err = -err;
      if (err > worst) worst = err;
      sum += err * err;
      count++;
    end
    fi_log::info($sformatf(
                 "residual CFO over %0d slots after convergence: rms %.1f Hz, max %.1f Hz (%.2f%% of the spacing)",
                 count,
                 count ? $sqrt(sum / count) : 0.0,
                 worst,
                 100.0 * worst / scs_hz
                 ));
    fi_log::check(count > 0, "no LOOPS record after convergence");
    fi_log::check(worst <= 0.02 * scs_hz, $sformatf(
                  "residual CFO %.1f Hz over 2%% of the spacing", worst));
  endtask

  task run();
    int len;
    // the step is set here because configure() runs before the fields of this class exist
    if (name == "loops_fusion") begin
      step_slot = 4;
      step_cfo = 700.0;
      step_delay = 1.5;
    end
    build_wave(len);
    env.rx.wave_len = len;
    env.eq.ready_pct = ready_pct;
    setup_dut();
    fork
      record_beats();
      observe();
    join_none
    actions_done = 0;
    fork
      begin
        actions();
        actions_done = 1;
      end
    join_none
    env.rx.run_to(len, 20 * len + 10000);
    wait (actions_done);
    drain();
    model_run(len);
    fi_log::info($sformatf(
                 "%0d estimates and %0d fi_ls pilot work items taken, model %0d and %0d",
                 count_kind(0) + count_kind(3),
                 count_kind(1),
                 fm_top_reg(9),
                 fm_top_npilots()
                 ));
    fi_log::info($sformatf("%0d estimates came with a pilot input", count_kind(3)));
    fi_log::check(fm_top_order_error() == 0 && fm_top_ambiguous() == 0, $sformatf(
                  "%0d gated estimates too close to a pilot input to order", fm_top_ambiguous()));
    fi_log::check(fm_top_order_error() == 0, "the block took inputs that the model had not produced");
    fi_log::check(count_kind(1) == fm_top_npilots(), "pilot work items differ from the model");
    fi_log::check(count_kind(0) + count_kind(3) == fm_top_reg(9), "estimates differ from the model");
    if (name == "loops_fading") residual_cfo();
    if (name == "loops_step_trs") check_step();
    if (name == "loops_replace") begin
      fi_log::info($sformatf(
                   "%0d estimates of the old placement found a new record of their symbol, %0d gated",
                   fm_top_stale(0), fm_top_stale(1)));
      fi_log::check(fm_top_stale(1) > 0, "no gated estimate of the old placement met a new record");
    end
    cfo_hz += step_cfo;
    compare_front();
    check_settling();
    check_rs_records();
    check_job_records();
  endtask
endclass
