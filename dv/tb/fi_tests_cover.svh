// directed cases for the event, stall and estimate bins that random traffic seldom reaches

// flush inside an m_eq packet while every beat is taken, then a new placement and job
class fi_test_flush_streaming extends fi_test_pdsch;
  localparam int REPLACE_SLOT = 2;
  int pre_count = 0;
  bit before_flush = 0;
  fi_beat pre_beats[$];
  fi_record pre_rs[$];

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 3;
    ready_pct = 100;
    for (int sl = 0; sl < nslots; sl++) begin
      fi_desc d = pdsch(1, 2, 0, 14'h0004, 0, 17);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(6);
      late_flag.push_back(sl == REPLACE_SLOT);
    end
    super.configure();
  endfunction

  task automatic actions();
    int tag;
    longint mark;

    // one whole packet, then a few beats into the next
    while (!ended_packet()) @(posedge vif.aclk);
    mark = env.eq.count;
    while (env.eq.count < mark + 40) @(posedge vif.aclk);
    fw.flush();
    foreach (acc_outcome[j]) acc_outcome[j] = OUT_FLUSHED;

    // outputs of the flushed jobs are checked against their own model run
    env.cycles(200);
    pre_count = acc_jobs.size();
    pre_beats = env.eq.beats;
    env.eq.beats.delete();
    foreach (env.meas.records[i])
      if (env.meas.records[i].rtype() == `FI_REC_RS) pre_rs.push_back(env.meas.records[i]);

    // new placement and one job
    fw.wr(R_PLACE_INDEX, 32'(symbol_start(REPLACE_SLOT, 0)));
    fw.wr(R_PLACE_POS, {16'(REPLACE_SLOT), 16'd0});
    fw.wr(R_PLACE_CMD, 32'd1);
    commit_job(jobs[REPLACE_SLOT], CAUSE_NONE, tag);
    expect_reg(R_EVT_STATUS, 32'd1 << EVT_FLUSH_DONE, 32'd1 << EVT_FLUSH_DONE, "FLUSH_DONE");
  endtask

  function bit ended_packet();
    foreach (env.eq.beats[i]) if (env.eq.beats[i].last) return 1;
    return 0;
  endfunction

  virtual task automatic model_setup();
    super.model_setup();
    if (!before_flush) fm_top_place(int'(symbol_start(REPLACE_SLOT, 0)), 0, REPLACE_SLOT);
  endtask

  // beats of a cut packet up to its closing beat
  function void check_partial(fi_beat pkt[$], int k);
    int bad = 0;
    fi_log::check(pkt.size() - 1 < (fm_top_packet(k) >> 8), $sformatf(
                  "cut packet of %0d beats, model packet %0d", pkt.size(), fm_top_packet(k) >> 8));
    for (int b = 0; b + 1 < pkt.size() && b < (fm_top_packet(k) >> 8); b++) begin
      longint data;
      int user;
      int last;
      fm_top_beat(k, b, data, user, last);
      if (pkt[b].data != 64'(data) || pkt[b].user != 32'(user) || pkt[b].last != 1'(last)) begin
        bad++;
        if (bad <= 4)
          fi_log::error($sformatf(
                        "cut packet beat %0d: %016h %08h, model %016h %08h",
                        b,
                        pkt[b].data,
                        pkt[b].user,
                        data,
                        user
                        ));
      end
    end
    fi_log::check(bad == 0, $sformatf("cut packet: %0d beats differ", bad));
  endfunction

  task automatic check_before_flush();
    int expected[int][$];
    int taken[int];
    int cut = 0;
    int whole = 0;
    fi_beat pkt[$];

    // the jobs committed before the flush, without it
    before_flush = 1;
    model_setup();
    for (int j = 0; j < pre_count; j++) begin
      for (int n = 0; n < 24; n++) fm_top_desc(n, int'(acc_jobs[j].word(n)));
      fm_top_commit(acc_tags[j]);
    end
    fi_model_run(env.rx.wave_len);
    before_flush = 0;
    for (int k = 0; k < fm_top_npackets(); k++) expected[fm_top_packet(k)&15].push_back(k);

    // m_eq
    foreach (pre_beats[i]) begin
      int tag;
      pkt.push_back(pre_beats[i]);
      if (!pre_beats[i].last) continue;
      tag = int'(pkt[0].user[21:18]);
      if (!taken.exists(tag)) taken[tag] = 0;
      if (!expected.exists(tag) || taken[tag] >= expected[tag].size()) begin
        fi_log::error($sformatf("m_eq packet of tag %0d before the flush not expected", tag));
      end else if (pre_beats[i].user[`FI_EQU_ABORT_LSB]) begin
        sb.check_aborted(pkt);
        check_partial(pkt, expected[tag][taken[tag]]);
        cut++;
      end else begin
        sb.check_packet(pkt, expected[tag][taken[tag]]);
        whole++;
      end
      taken[tag]++;
      pkt.delete();
    end
    fi_log::check(pkt.size() == 0, $sformatf("%0d m_eq beats before the flush without TLAST",
                                             pkt.size()));
    fi_log::check(whole > 0 && cut == 1, $sformatf(
                  "%0d whole m_eq packets before the flush and %0d cut", whole, cut));
    fi_log::info($sformatf("%0d whole m_eq packets before the flush, %0d cut", whole, cut));

    // RS records
    fi_log::check(pre_rs.size() > 0, "no RS record before the flush");
    foreach (pre_rs[r]) begin
      int found = 0;
      for (int j = 0; j < pre_count; j++)
      for (int i = 0; i < fm_top_nest_of(j); i++) begin
        if (pre_rs[r].word.size() != 6 || pre_rs[r].word[0] != 32'(fm_top_rs_record(j, i, 0)) ||
            pre_rs[r].word[1][15:0] != 16'(fm_top_rs_record(j, i, 1)))
          continue;
        found++;
        for (int w = 1; w < 6; w++) begin
          bit [31:0] mask = w == 1 ? 32'h0000ffff : 32'hffffffff;
          fi_log::check((pre_rs[r].word[w] & mask) == (32'(fm_top_rs_record(j, i, w)) & mask),
                        $sformatf(
                        "RS record before the flush word %0d: %08h, model %08h",
                        w,
                        pre_rs[r].word[w],
                        fm_top_rs_record(
                            j, i, w
                        )
                        ));
        end
      end
      fi_log::check(found == 1, $sformatf(
                    "RS record %08h %08h before the flush matches %0d model records",
                    pre_rs[r].word[0],
                    pre_rs[r].word[1],
                    found
                    ));
    end
  endtask

  task run();
    super.run();
    check_before_flush();
  endtask
endclass

// reset with jobs queued and the timeline running before any output, then the whole scenario
class fi_test_reset_queued extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    nslots = 2;
    for (int sl = 0; sl < nslots; sl++) begin
      fi_desc d = pdsch(1, 2, 0, 14'h0004, 0, 17);
      d.slot = 16'(sl);
      jobs.push_back(d);
      qm.push_back(6);
    end
    super.configure();
  endfunction

  task run();
    int len;
    bit [31:0] v;
    fi_record recs[$];
    build_wave(len);
    env.rx.wave_len = len;
    setup_dut();

    // stop before the first RS symbol is complete, so no job has output
    env.rx.run_to(window_start(0, rng.range(0, 2)) + rng.range(0, 1 << log2), 20 * len);
    repeat (rng.range(0, 3)) @(posedge vif.aclk);
    env.rx.stop();
    fw.rd(R_QUEUE, v);
    fi_log::check(int'(v[4:0]) == acc_jobs.size(), $sformatf(
                  "QUEUE %08h before the reset, %0d jobs committed", v, acc_jobs.size()));
    fi_log::check(env.eq.count == 0 && env.pbch.count == 0, "output before the reset");
    vif.aresetn <= 1'b0;
    env.cycles(rng.range(1, 10));
    vif.aresetn <= 1'b1;
    env.cycles(2);

    // nothing of the queued jobs survives
    foreach (fi_reg_map::regs[i]) begin
      fi_reg_def r = fi_reg_map::regs[i];
      expect_reg(r.addr, r.reset, 32'hffffffff, r.name);
    end
    env.cycles(200);
    fi_rec_check::take(env.meas, `FI_REC_JOB, recs);
    fi_log::check(recs.size() == 0, $sformatf("%0d job records for jobs cut by reset", recs.size()));

    env.eq.clear();
    env.pbch.clear();
    env.meas.clear();
    env.rx.reset_counts();
    acc_jobs.delete();
    acc_tags.delete();
    acc_outcome.delete();
    fw.forget_staging();
    super.run();
  endtask
endclass

// m_pbch held off from before its first beat for a whole SSB packet, then once inside a packet
class fi_test_pbch_holdoff extends fi_test_pdsch;
  int first_hold = 1000;
  int inner_hold = 100;

  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_ssb_burst b = new;
    fi_desc d = new;
    log2 = 9;
    n_prb = 24;
    b.sc0 = rng.range(0, 12 * n_prb - 240);
    b.nid1 = rng.range(0, 335);
    b.nid2 = rng.range(0, 2);
    b.i_ssb = rng.range(0, b.lmax - 1);
    b.n_hf = rng.range(0, 1);
    bursts.push_back(b);
    d.make_ssb(b.first, b.sc0, b.nid2, 0, 0, b.nid1);
    jobs.push_back(d);
    qm.push_back(2);
    snr = 8.0;
    ready_pct = 100;
    super.configure();
  endfunction

  task automatic actions();
    longint held;
    env.pbch.hold = 1;
    while (!vif.pbch_tvalid) @(posedge vif.aclk);
    env.cycles(first_hold);
    held = env.pbch.stall_cycles;
    fi_log::check(held >= first_hold - 2 && env.pbch.beats.size() == 0, $sformatf(
                  "m_pbch stalled %0d cycles with %0d beats taken in the first hold",
                  held,
                  env.pbch.beats.size()));
    env.pbch.hold = 0;

    // again in the middle of the packet
    while (env.pbch.beats.size() < 200) @(posedge vif.aclk);
    env.pbch.hold = 1;
    env.cycles(inner_hold);
    env.pbch.hold = 0;
    fi_log::check(env.pbch.stall_cycles - held >= inner_hold - 2, $sformatf(
                  "m_pbch stalled %0d cycles in the second hold", env.pbch.stall_cycles - held));
  endtask
endclass

// cubic kernel on one-PRB allocations at both carrier edges and inside the carrier
class fi_test_kernel_one_prb extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    int start[3] = '{0, rng.range(1, n_prb - 2), n_prb - 1};
    foreach (start[k]) begin
      fi_desc d = pdsch(1, k == 1 ? 2 : 1, 0, 14'h0004, start[k], 1);
      d.kernel = `FI_KERN_CUBIC;
      jobs.push_back(d);
      qm.push_back(4);
    end
    super.configure();
  endfunction
endclass

// 16-PRB bundles over the whole carrier, rank 4 with per-pair weights
class fi_test_bundle_carrier extends fi_test_pdsch;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  virtual function void configure();
    fi_desc d = pdsch(1, 4, 0, 14'h0004, 0, n_prb);
    d.bundle = 3'd4;
    d.kernel = `FI_KERN_SET_A;
    jobs.push_back(d);
    qm.push_back(6);
    snr = 35.0;
    super.configure();
  endfunction
endclass
