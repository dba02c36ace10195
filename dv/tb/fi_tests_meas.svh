// measurements and record order of m_meas, each against the model and the rule itself

// flat noiseless channel at the true timing: the lag correlations are one, so the delay
// spread is zero and the first-path timing equals the mean delay
class fi_test_spread extends fi_test_pdsch;
  // Largest spread (Q8.8) left by the page rounding, which makes the unit estimates differ a
  // little. R a few LSBs below one already gives 10 to 20, because the spread grows as the root.
  localparam int SpreadTolerance = 32;
  int fpt[$];

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_desc d;
    snr = 300.0;
    fading = 0;
    case (name)
      "spread_flat_a": begin
        d = pdsch(2, 1, 0, 14'h0004, 0, 15);
        d.bundle = 3'd4;
        jobs.push_back(d);
        qm.push_back(4);
      end
      "spread_flat_b": begin
        d = pdsch(1, 1, 0, 14'h0004, 4, 3);
        d.bundle = 3'd3;
        jobs.push_back(d);
        qm.push_back(4);
      end
      "spread_flat_c": begin
        d = pdsch(1, 1, 0, 14'h0004, 9, 1);
        d.bundle = 3'd4;
        jobs.push_back(d);
        qm.push_back(4);
      end
      default: begin
        // TRS of 8, 13 and 17 PRBs, one job a slot
        int start[3] = '{0, 4, 0};
        int count[3] = '{8, 13, 17};
        // two symbols of fourteen carry power, so the rms is set lower to keep their peaks unclipped
        nslots = 3;
        level_db = 24.0;
        for (int sl = 0; sl < 3; sl++) begin
          d = new;
          d.make_trs(14'h0110, start[sl], count[sl]);
          d.slot = 16'(sl);
          jobs.push_back(d);
          qm.push_back(2);
        end
      end
    endcase
    super.configure();
  endfunction

  // FPT_TIMING once each TRS job has ended, before the next slot's TRS symbols
  task automatic actions();
    foreach (acc_jobs[j]) begin
      bit [31:0] v;
      if (acc_jobs[j].jtype != `FI_JOB_TRS) continue;
      while (!ended(acc_tags[j], int'(acc_jobs[j].slot))) @(posedge vif.aclk);
      fw.rd(R_FPT_TIMING, v);
      fpt.push_back(int'($signed(v[15:0])));
    end
  endtask

  function bit ended(int tag, int slot);
    foreach (env.meas.records[i])
      if (env.meas.records[i].rtype() == `FI_REC_JOB && env.meas.records[i].tag() == tag &&
          env.meas.records[i].word.size() == 3 && int'(env.meas.records[i].word[1][15:0]) == slot)
        return 1;
    return 0;
  endfunction

  task automatic check_more();
    int rs = 0;
    int t = 0;
    fi_log::check(fi_wave_nclip() == 0, $sformatf(
                  "%0d clipped samples in the waveform of a flat channel", fi_wave_nclip()));

    // the rule itself, on the block's own RS records
    foreach (arrived[i]) begin
      fi_record r = arrived[i];
      int mean;
      int spread;
      if (r.rtype() != `FI_REC_RS || r.word.size() != 6) continue;
      rs++;
      mean   = int'($signed(r.word[4][15:0]));
      spread = int'($signed(r.word[4][31:16]));
      fi_log::info($sformatf(
                   "RS record of tag %0d slot %0d symbol %0d: mean delay %0d, spread %0d (Q8.8)",
                   r.tag(),
                   r.word[1][15:0],
                   r.word[0][19:16],
                   mean,
                   spread
                   ));
      fi_log::check(spread >= -SpreadTolerance && spread <= SpreadTolerance, $sformatf(
                    "flat channel: spread %0d (Q8.8) in the RS record of tag %0d symbol %0d",
                    spread,
                    r.tag(),
                    r.word[0][19:16]
                    ));
    end
    fi_log::check(rs > 0, "no RS record to check");

    // first-path timing: the mean delay of the job's last TRS symbol, in the block and the model
    foreach (acc_jobs[j]) begin
      int k = model_index(j);
      int last = -1;
      int model_fpt;
      if (acc_jobs[j].jtype != `FI_JOB_TRS) continue;
      if (t >= fpt.size()) begin
        fi_log::error($sformatf("FPT_TIMING not read after the TRS job of slot %0d", acc_jobs[j].slot));
        t++;
        continue;
      end
      foreach (arrived[i])
        if (arrived[i].rtype() == `FI_REC_RS && arrived[i].word.size() == 6 &&
            arrived[i].tag() == acc_tags[j] &&
            int'(arrived[i].word[1][15:0]) == int'(acc_jobs[j].slot))
          last = i;
      if (last < 0) begin
        fi_log::error($sformatf("no RS record of the TRS job of slot %0d", acc_jobs[j].slot));
      end else begin
        int mean = int'($signed(arrived[last].word[4][15:0]));
        int spread = int'($signed(arrived[last].word[4][31:16]));
        fi_log::info($sformatf(
                     "TRS slot %0d: FPT_TIMING %0d, mean delay %0d (Q8.8)", acc_jobs[j].slot, fpt[t], mean));
        fi_log::check(fpt[t] == mean - spread, $sformatf(
                      "FPT_TIMING %0d after the TRS job of slot %0d, record says mean delay %0d and spread %0d",
                      fpt[t],
                      acc_jobs[j].slot,
                      mean,
                      spread
                      ));
        fi_log::check(mean - fpt[t] >= -SpreadTolerance && mean - fpt[t] <= SpreadTolerance, $sformatf(
                      "flat channel: FPT_TIMING %0d (Q8.8) after the TRS job of slot %0d, mean delay %0d",
                      fpt[t],
                      acc_jobs[j].slot,
                      mean
                      ));
      end
      for (int e = 0; e < fm_top_nest_of(k); e++) begin
        int w4 = fm_top_rs_record(k, e, 4);
        model_fpt = int'($signed(w4[15:0])) - int'($signed(w4[31:16]));
        if (model_fpt > 32767) model_fpt = 32767;
        if (model_fpt < -32768) model_fpt = -32768;
      end
      fi_log::check(fm_top_nest_of(k) > 0 && fpt[t] == model_fpt, $sformatf(
                    "FPT_TIMING %0d after the TRS job of slot %0d, model %0d",
                    fpt[t],
                    acc_jobs[j].slot,
                    model_fpt
                    ));
      t++;
    end
  endtask
endclass

// A PDSCH job and fifteen HOLD jobs far ahead fill the queue. Once m_eq has started, a HOLD
// commit is written again after every FULL refusal, so it takes the PDSCH job's tag in the
// cycle the tag is freed. The PDSCH job's RS and EQ records must have left before its JOB
// record, or they would name a tag that the new job already holds.
class fi_test_record_order extends fi_test_pdsch;
  localparam int HeldSlot = 100;
  fi_desc extra;
  int extra_tag = -1;
  longint accept_cycle = -1;
  int refusals = 0;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    int rank = name.substr(name.len() - 1, name.len() - 1).atoi();
    fi_desc d = pdsch(1, rank, 0, 14'h0004, 0, 17);
    jobs.push_back(d);
    qm.push_back(6);
    late_flag.push_back(0);
    for (int k = 0; k < 15; k++) begin
      d = new;
      d.make_hold(14'h3fff);
      d.slot = 16'(HeldSlot + k);
      jobs.push_back(d);
      qm.push_back(2);
      late_flag.push_back(0);
    end
    extra = new;
    extra.make_hold(14'h3fff);
    extra.slot = 16'(HeldSlot + 50);
    super.configure();
  endfunction

  task automatic actions();
    bit [1:0] resp;
    bit [31:0] v;
    longint give_up;
    expect_reg(R_QUEUE, 32'd16, 32'h1f, "QUEUE with sixteen jobs");
    while (env.eq.beats.size() == 0) @(posedge vif.aclk);
    fw.stage(extra);
    give_up = longint'(vif.cycle) + 200000;
    do begin
      fw.axil.write(R_COMMIT, 32'd0, resp);
      fw.rd(R_COMMIT, v);
      if (resp != RESP_OKAY) begin
        fi_log::check(v[20:16] == CAUSE_FULL, $sformatf(
                      "HOLD commit refused with cause %0d", v[20:16]));
        refusals++;
      end
    end while (resp != RESP_OKAY && longint'(vif.cycle) < give_up);
    fi_log::check(resp == RESP_OKAY, "HOLD commit still refused after the PDSCH job");
    if (resp == RESP_OKAY) begin
      extra_tag = int'(v[3:0]);
      accept_cycle = longint'(vif.cycle);
      acc_jobs.push_back(extra);
      acc_tags.push_back(extra_tag);
      acc_outcome.push_back(-1);
      fi_log::info($sformatf(
                   "HOLD commit accepted with tag %0d after %0d FULL refusals, read back in cycle %0d",
                   extra_tag,
                   refusals,
                   accept_cycle
                   ));
      fi_log::check(extra_tag == acc_tags[0], $sformatf(
                    "HOLD commit took tag %0d, the PDSCH job had tag %0d", extra_tag, acc_tags[0]));
    end

    // the held jobs end so that the queue empties
    env.cycles(2000);
    foreach (acc_jobs[j])
      if (acc_jobs[j].jtype == `FI_JOB_HOLD) fw.wr(R_HOLD_RELEASE, 32'(acc_tags[j]));
  endtask

  task automatic check_more();
    longint job_cycle = -1;
    int job_seen = 0;
    bit [31:0] drops;
    fw.rd(R_CNT_MEAS_DROP, drops);
    fi_log::check(drops == 0, $sformatf("%0d m_meas records dropped", drops));

    // the rule itself for the PDSCH job: nothing of its tag but JOB and the HOLD's own after it
    foreach (arrived[i]) begin
      fi_record r = arrived[i];
      if (r.tag() != acc_tags[0]) continue;
      if (r.rtype() == `FI_REC_JOB) begin
        if (job_seen == 0) job_cycle = longint'(r.cycle);
        job_seen++;
        continue;
      end
      if (r.rtype() inside {`FI_REC_RS, `FI_REC_EQ})
        fi_log::check(job_seen == 0, $sformatf(
                      "record type %02h of tag %0d left in cycle %0d, after the PDSCH job's JOB record in cycle %0d",
                      r.rtype(),
                      r.tag(),
                      r.cycle,
                      job_cycle
                      ));
    end
    fi_log::check(job_seen == 2, $sformatf(
                  "%0d JOB records of tag %0d, expected the PDSCH job's and the HOLD job's",
                  job_seen,
                  acc_tags[0]
                  ));
  endtask
endclass

// flat noiseless channel at the true timing, PDSCH RS in symbols 2 and 9 whose pages take
// different block exponents, so the Doppler of symbol 9 stays near zero only when the time
// correlation takes both exponents
class fi_test_doppler_exp extends fi_test_pdsch;
  localparam bit [13:0] RsSymbols = 14'h0204;
  localparam bit [13:0] FilledSymbol = 14'h0004;
  localparam int LaterSymbol = 9;
  // a static channel leaves only the page rounding, a few Hz
  localparam int DopplerLimit = 30;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  function void add(int slot, int dmrs_type, int rank, int count);
    fi_desc d = pdsch(dmrs_type, rank, 0, RsSymbols, rng.range(0, n_prb - count), count);
    d.slot = 16'(slot);
    jobs.push_back(d);
    qm.push_back(4);
  endfunction

  virtual function void configure();
    snr = 300.0;
    fading = 0;
    nslots = name == "doppler_exp_d" ? 4 : 2;
    // symbol 2 holds far more power than the rest, so the rms is set lower to keep it unclipped
    if (name != "doppler_exp_d") level_db = 24.0;
    case (name)
      "doppler_exp_a": begin
        n_prb = 17;
        add(0, 1, 1, 2);
        add(1, 2, 1, 4);
      end
      "doppler_exp_b": begin
        n_prb = 14;
        add(0, 1, 2, 3);
        add(1, 2, 2, 2);
      end
      "doppler_exp_c": begin
        n_prb = 15;
        add(0, 2, 2, 4);
        add(1, 1, 1, 3);
      end
      default: begin
        // one PRB with data in the free CDM group of the RS symbols, whose energy then varies
        // around the exponent step of the default level
        n_prb = 17;
        for (int sl = 0; sl < nslots; sl++) add(sl, 1, 1, 1);
        foreach (jobs[j]) begin
          jobs[j].bundle = 3'd1;
          jobs[j].data_mask |= 16'(RsSymbols);
        end
      end
    endcase
    super.configure();
  endfunction

  // another user's QPSK below and above the job's PRBs, in symbol 2 only
  virtual function void build_extra();
    if (name == "doppler_exp_d") return;
    foreach (jobs[j]) begin
      fi_desc d = jobs[j];
      int lmap = 0;
      int lo[2] = '{0, int'(d.prb_start) + int'(d.prb_count)};
      int hi[2] = '{int'(d.prb_start), n_prb};
      for (int y = 0; y < 4; y++) lmap |= int'(d.lmap[y]) << (4 * y);
      for (int part = 0; part < 2; part++) begin
        if (hi[part] <= lo[part]) continue;
        void'(fi_wave_occ(
            int'(`FI_JOB_PDSCH),
            int'(d.slot),
            0,
            int'(FilledSymbol),
            int'(d.pat),
            int'(d.spacing),
            int'(d.offset),
            int'(d.gstep),
            int'(d.ngroup),
            0,
            int'(d.fcc),
            0,
            int'(d.rank),
            lmap,
            lo[part],
            hi[part] - lo[part],
            0,
            1.0,
            2,
            int'(seed) + 50 + 2 * j + part
        ));
      end
    end
  endfunction

  task automatic check_more();
    int later = 0;
    int pairs = 0;
    int falling = 0;
    foreach (acc_jobs[j])
      fi_log::info($sformatf("job of tag %0d: %s", acc_tags[j], acc_jobs[j].describe()));
    fi_log::check(fi_wave_nclip() == 0, $sformatf(
                  "%0d clipped samples in the waveform of a flat channel", fi_wave_nclip()));

    // the rule itself, on the block's own RS records
    foreach (arrived[i]) begin
      fi_record r = arrived[i];
      int doppler;
      if (r.rtype() != `FI_REC_RS || r.word.size() != 6 || int'(r.word[0][19:16]) != LaterSymbol)
        continue;
      later++;
      doppler = int'(r.word[5][31:16]);
      fi_log::info($sformatf(
                   "RS record of tag %0d slot %0d symbol %0d: Doppler %0d Hz",
                   r.tag(),
                   r.word[1][15:0],
                   LaterSymbol,
                   doppler
                   ));
      fi_log::check(doppler <= DopplerLimit, $sformatf(
                    "static channel: Doppler %0d Hz in the RS record of tag %0d slot %0d symbol %0d",
                    doppler,
                    r.tag(),
                    r.word[1][15:0],
                    LaterSymbol
                    ));
    end
    fi_log::check(later == acc_jobs.size(), $sformatf(
                  "%0d RS records of symbol %0d for %0d jobs", later, LaterSymbol, acc_jobs.size()
                  ));

    // the model's estimate exponents of the two RS pages of every correlated pair
    foreach (acc_jobs[j]) begin
      int k = model_index(j);
      for (int e = 0; e < fm_top_nest_of(k); e++) begin
        int exp_now;
        int exp_prev;
        int prev = -1;
        int doppler;
        if (fm_top_entry_info(k, e, 2) != 1) continue;
        pairs++;
        for (int p = 0; p < fm_top_nest_of(k); p++)
        if (fm_top_entry_info(k, p, 0) == fm_top_entry_info(k, e, 3)) prev = p;
        exp_now  = fm_top_entry_info(k, e, 1);
        exp_prev = fm_top_entry_info(k, prev, 1);
        doppler = (fm_top_rs_record(k, e, 5) >> 16) & 16'hffff;
        fi_log::info($sformatf(
                     "model slot %0d: rows of symbol %0d exponent %0d, of symbol %0d exponent %0d, Doppler %0d Hz",
                     acc_jobs[j].slot,
                     fm_top_entry_info(
                         k, e, 3
                     ),
                     exp_prev,
                     fm_top_entry_info(
                         k, e, 0
                     ),
                     exp_now,
                     doppler
                     ));
        fi_log::check(prev >= 0, $sformatf(
                      "model slot %0d: no estimate of symbol %0d",
                      acc_jobs[j].slot,
                      fm_top_entry_info(
                          k, e, 3
                      )
                      ));
        fi_log::check(doppler <= DopplerLimit, $sformatf(
                      "static channel: model Doppler %0d Hz for slot %0d symbol %0d",
                      doppler,
                      acc_jobs[j].slot,
                      fm_top_entry_info(
                          k, e, 0
                      )
                      ));
        if (prev >= 0 && exp_prev > exp_now) falling++;
      end
    end
    fi_log::check(pairs == acc_jobs.size(), $sformatf(
                  "%0d correlated RS pairs in the model for %0d jobs", pairs, acc_jobs.size()));
    // Only an earlier page with the higher exponent lowers the uncorrected ratio. The other
    // way round the ratio rises above one, where it saturates and the Doppler stays at zero.
    fi_log::check(falling > 0, $sformatf(
                  "no pair of the %0d has an earlier RS page with the higher exponent, so the test misses its case",
                  pairs
                  ));
  endtask
endclass
