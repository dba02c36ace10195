// pages of the first placement held across four more placements, so the fourth GO must wait
class fi_test_epoch extends fi_test_pdsch;
  string rounds[$];
  string round = "";
  int placements;
  int last_go;
  int taken;
  bit unconfirmed;
  int paused_at;
  bit seen_pending;
  longint release_cycle;
  longint take_seen_cycle;
  longint last_pending_cycle;
  bit [31:0] tl_values[$];

  // model steps in order: 0 GO, 1 pause, 2 TL_POS read, 3 take, 4 flush
  int step_kind[$];
  int step_at[$];
  int step_arg0[$];
  int step_arg1[$];
  int step_arg2[$];

  function new(vif_t vif, string name);
    string only;
    super.new(vif, name);
    if ($value$plusargs("round=%s", only)) begin
      rounds.push_back(only);
    end else if (name == "epoch_wrap") begin
      rounds.push_back("eq");
      rounds.push_back("ls");
    end else begin
      rounds.push_back("latest");
      rounds.push_back("flush");
    end
  endfunction

  // the held jobs of slot 1, and a job of slot 5 committed under the placement that was taken
  virtual function void configure();
    fi_desc d;
    if (round == "") return;
    jobs.delete();
    qm.delete();
    late_flag.delete();
    coef_addr.delete();
    coef_data.delete();
    nslots = 6;
    check_front = 1;
    if (round == "ls") begin
      // Wiener weights list all four estimates in every data symbol, and the data symbols follow
      // the last RS symbol, so the TRS behind the job waits for entries until m_eq has taken its
      // data and keeps its pages for fi_ls, in the same fi_ls order as in the model
      d = pdsch(1, 1, 0, 14'h0524, 0, 17);
      d.data_mask = 16'h3800;
      d.tmode = `FI_TIME_WIENER;
      d.tset = 1;
      d.slot = 1;
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(0);
      d = new;
      d.make_trs(14'h00d8, 0, 17);
      d.slot = 1;
      jobs.push_back(d);
      qm.push_back(2);
      late_flag.push_back(0);
      for (int l = 0; l < 14; l++)
      for (int pos = 0; pos < 4; pos++) begin
        coef_addr.push_back(2048 + 64 + 4 * l + pos);
        coef_data.push_back(pos == 0 ? 700 : 108);
      end
    end else begin
      d = pdsch(1, 1, 0, 14'h0004, 0, 17);
      d.slot = 1;
      jobs.push_back(d);
      qm.push_back(4);
      late_flag.push_back(0);
    end
    d = pdsch(1, 2, 0, 14'h0004, 0, 17);
    d.slot = 5;
    jobs.push_back(d);
    qm.push_back(4);
    late_flag.push_back(1);
    super.configure();
  endfunction

  function longint flat_start(int f);
    return symbol_start(f / 14, f % 14);
  endfunction

  // the middle of a symbol's FFT window
  function longint flat_mid(int f);
    return window_start(f / 14, f % 14) + (1 << log2) / 2;
  endfunction

  function int vectors_now();
    longint n = env.rx.beat[0];
    if (paused_at >= 0) return paused_at;
    for (int a = 1; a < 4; a++) if (env.rx.beat[a] < n) n = env.rx.beat[a];
    return int'(n);
  endfunction

  function void add_step(int kind, int at, int arg0, int arg1, int arg2);
    step_kind.push_back(kind);
    step_at.push_back(at);
    step_arg0.push_back(arg0);
    step_arg1.push_back(arg1);
    step_arg2.push_back(arg2);
  endfunction

  // Every placement, take and flush comes with the samples stopped in the middle of a symbol and
  // the block settled, so that the model can put it at an exact vector.
  task automatic pause(int f);
    paused_at = int'(flat_mid(f));
    env.rx.run_to(paused_at, 20 * paused_at + 10000);
    env.cycles(2000);
    add_step(1, paused_at, 0, 0, 0);
  endtask

  // A read that shows PLACE_PENDING clear after a GO is where the block took it. Such a read is
  // not exact, because the first event of the placement may not have been announced yet.
  task automatic read_tl(bit exact, output bit [31:0] v);
    int beats;
    fw.rd(R_TL_POS, v);
    beats = env.eq.beats.size();
    if (!v[5] && unconfirmed) begin
      add_step(3, vectors_now(), beats, 0, 0);
      unconfirmed = 0;
      taken = last_go;
      take_seen_cycle = longint'(vif.cycle);
    end
    if (v[5]) begin
      seen_pending = 1;
      last_pending_cycle = longint'(vif.cycle);
    end
    add_step(2, vectors_now(), beats, exact, 0);
    tl_values.push_back(v);
  endtask

  // placement k on the waveform's symbol grid, numbered from slot 10 k on
  task automatic go(int f);
    bit [31:0] v;
    int slot;
    placements++;
    slot = 10 * placements + f / 14;
    fw.wr(R_PLACE_INDEX, 32'(flat_start(f)));
    fw.wr(R_PLACE_POS, {16'(slot), 12'd0, 4'(f % 14)});
    fw.wr(R_PLACE_CMD, 32'd1);
    add_step(0, vectors_now(), int'(flat_start(f)), f % 14, slot);
    last_go = placements;
    unconfirmed = 1;
    env.cycles(150);
    read_tl(paused_at >= 0, v);
  endtask

  task automatic release_pages();
    bit [31:0] v;
    release_cycle = longint'(vif.cycle);
    env.eq.hold = 0;
    do begin
      env.cycles(20);
      read_tl(0, v);
    end while (v[5] && longint'(vif.cycle) < release_cycle + 200000);
    fi_log::check(!v[5], "placement still pending 200000 cycles after m_eq was released");
    env.cycles(150);
    read_tl(1, v);
  endtask

  // the flush waits for m_eq, which is released once the flush has started
  task automatic flush_pending();
    bit [1:0] resp;
    bit [31:0] v;
    fw.axil.write(R_CTRL, 32'd1, resp);
    fi_log::check(resp == RESP_OKAY, "flush write refused");
    add_step(4, paused_at, 0, 0, 0);
    unconfirmed = 0;
    foreach (acc_outcome[j]) acc_outcome[j] = OUT_FLUSHED;
    env.cycles(300);
    release_cycle = longint'(vif.cycle);
    env.eq.hold = 0;
    fw.rd(R_STATE, v);
    fi_log::check(!v[0], "STATE.FLUSHING still set after the flush");
    env.cycles(3000);
    read_tl(1, v);
    fi_log::check(v[5:4] == 2'b00, $sformatf(
                  "TL_POS %08h after a flush with a placement pending", v));
  endtask

  task automatic run_round();
    bit [31:0] v;
    int len;
    int tag;
    fi_desc d;
    configure();
    build_wave(len);
    env.rx.wave_len = len;
    env.eq.ready_pct = 100;
    env.eq.hold = 1;
    paused_at = -1;
    setup_dut();

    // slot 1 goes by with its pages held, then three placements that reuse no epoch in use
    pause(30);
    go(32);
    pause(33);
    go(35);
    pause(36);
    go(38);
    pause(39);

    // The fourth waits while the timeline runs on under the third. In the latest round a second
    // GO replaces it after the events of the third that fi_fft held at the first GO have gone by,
    // so that a block which takes both at once still holds no more than two events.
    go(60);
    paused_at = -1;
    for (int f = 41; f < 56; f += 3) begin
      if (round == "latest" && f == 44) begin
        pause(f);
        go(62);
        paused_at = -1;
      end else begin
        env.rx.run_to(flat_mid(f), 20 * flat_mid(f) + 10000);
        read_tl(0, v);
      end
    end
    pause(56);
    if (round == "flush") begin
      flush_pending();
      go(62);
    end else begin
      release_pages();
    end

    // traffic under the placement that was taken
    d = jobs[jobs.size()-1].copy();
    d.slot = 16'(10 * taken + 5);
    commit_job(d, CAUSE_NONE, tag);
    fi_log::info($sformatf("round %s: placement %0d taken, slot 5 of the waveform is slot %0d",
                           round, taken, d.slot));
    paused_at = -1;
    env.rx.run_to(len, 20 * len + 10000);
    drain();
    check_round(len);
  endtask

  virtual task automatic model_setup();
    super.model_setup();
    foreach (step_kind[i])
      case (step_kind[i])
        0: fm_top_place_at(step_at[i], step_arg0[i], step_arg1[i], step_arg2[i]);
        1: fm_top_pause_at(step_at[i]);
        2: fm_top_read_at(step_at[i], step_arg0[i], step_arg1[i]);
        3: fm_top_take_at(step_at[i], step_arg0[i]);
        default: begin
          fm_top_flush_at(step_at[i]);
          fm_top_base_word_at(step_at[i]);
        end
      endcase
  endtask

  task automatic check_round(int len);
    bit [31:0] v;
    model_setup();
    foreach (acc_jobs[j]) begin
      for (int n = 0; n < 24; n++) fm_top_desc(n, int'(acc_jobs[j].word(n)));
      fm_top_commit(acc_tags[j]);
      if (acc_outcome[j] == OUT_FLUSHED) fm_top_flushed(acc_tags[j]);
    end
    note_drops();
    fi_model_run(len);
    fi_log::info($sformatf("round %s: %0d pages, %0d m_eq beats, %0d TL_POS reads", round,
                           fm_top_npages(), sb.total_expected(), tl_values.size()));
    fi_log::check(sb.total_expected() > 0, "the model expects no output");
    compare_front();
    check_rs_records();
    compare_pbch(env.pbch, env.meas);
    sb.compare(env.eq);
    check_job_records();

    fi_log::check(fm_top_nreads() == tl_values.size(), $sformatf(
                  "%0d TL_POS reads, model %0d", tl_values.size(), fm_top_nreads()));
    foreach (tl_values[k]) begin
      bit [31:0] want;
      bit [31:0] mask;
      if (k >= fm_top_nreads()) break;
      want = 32'(fm_top_tl_read(k, 0));
      mask = 32'(fm_top_tl_read(k, 1));
      fi_log::check((tl_values[k] & mask) == (want & mask), $sformatf(
                    "TL_POS read %0d: %08h, model %08h (mask %08h)", k, tl_values[k], want, mask));
    end

    fi_log::check(seen_pending,
                  "PLACE_PENDING never read 1 while the pages of the first placement were held");
    if (round == "flush") begin
      fi_log::check(sb.aborted > 0, "no aborted packet closed the held job");
    end else begin
      fi_log::info($sformatf("round %s: placement %0d seen taken %0d cycles after the release",
                             round, taken, take_seen_cycle - release_cycle));
      fi_log::check(take_seen_cycle > release_cycle, $sformatf(
                    "placement %0d taken by cycle %0d, before m_eq was released in cycle %0d",
                    taken, take_seen_cycle, release_cycle));
    end

    // fi_ls still held the TRS pages after the last beat of the job in front of it
    if (round == "ls") begin
      int beats = fm_top_eq_summary(model_index(0), 0);
      longint last_beat = -1;
      if (beats > 0 && beats <= env.eq.beats.size())
        last_beat = longint'(env.eq.beats[beats-1].cycle);
      fi_log::info($sformatf("round ls: PLACE_PENDING last read 1 %0d cycles after the last beat",
                             last_pending_cycle - last_beat));
      fi_log::check(last_beat >= 0 && last_pending_cycle > last_beat, $sformatf(
                    "PLACE_PENDING last read 1 in cycle %0d, the last beat of the held job in %0d",
                    last_pending_cycle, last_beat));
    end

    fw.rd(R_PAGE_FREE, v);
    fi_log::check($countones(v[17:0]) >= 17, $sformatf("PAGE_FREE %05h after the traffic", v));
    expect_reg(R_STATE, {13'd0, 3'd6, 16'd0}, 32'h00070000, "STATE free entries");
    expect_reg(R_RESOURCES, 0, 32'hffffffff, "RESOURCES after the traffic");
  endtask

  // every round starts from reset with its own waveform
  task automatic clear_round();
    env.rx.stop();
    env.eq.clear();
    env.pbch.clear();
    env.meas.clear();
    env.rx.reset_counts();
    acc_jobs.delete();
    acc_tags.delete();
    acc_outcome.delete();
    fw.forget_staging();
    step_kind.delete();
    step_at.delete();
    step_arg0.delete();
    step_arg1.delete();
    step_arg2.delete();
    tl_values.delete();
    placements = 0;
    last_go = 0;
    taken = 0;
    unconfirmed = 0;
    seen_pending = 0;
    release_cycle = 0;
    take_seen_cycle = -1;
    last_pending_cycle = -1;
    drop_count = 0;
    sb = new;
  endtask

  task run();
    foreach (rounds[r]) begin
      round = rounds[r];
      clear_round();
      run_round();
    end
  endtask
endclass
