// Bounds of the front-end numerics (Lead and queue bounds) at N = 4096 and 8.0 cycles a vector:
// a pending placement is pulsed within Sv, and the page start or drop of a placed symbol comes
// within Hv vectors of its event.
`define FI_PLACE_SETTLE_CYC 76090
`define FI_PLACE_HEAD_CYC 71200

// default of the largest distance of a placement into the past, in samples
localparam int PLACE_FAR_PAST = 50000;

// segments of a placement sequence
localparam int SEG_NEAR = 0;
localparam int SEG_AHEAD = 1;
localparam int SEG_PAST = 2;
localparam int SEG_STOP = 3;
localparam int SEG_FFT = 4;
localparam int SEG_CP = 5;

// firmware steps of a sequence
localparam int ACT_PLACE = 0;
localparam int ACT_STOP = 1;
localparam int ACT_ARM = 2;

// random placement sequences at N = 256, every job retired and every GO taken within a bound
class fi_test_place_seq extends fi_test_place;
  int settle_cycles = `FI_PLACE_SETTLE_CYC;
  int job_cycles = `FI_PLACE_HEAD_CYC;
  int far_past = PLACE_FAR_PAST;
  bit far_ahead = 1;
  bit fft_change = 1;
  bit tl_stop = 1;
  int segments = 12;
  int segment_count[6];

  int act_kind[$];
  longint act_at[$];
  int act_arg[$];
  real act_pace[$];

  // per placement: whether its first symbol is promised a page and an estimate, whether it lies
  // 16 N or more in the past, and its segment
  bit checked[$];
  bit refuse[$];
  string purpose[$];
  int refusals;
  bit [31:0] tl_before;

  // FFT sizes from symbol 0 of a slot number on
  int numer_slot[$];
  int numer_log2[$];

  // slot number of waveform slot x on the running timeline is x + label_offset
  int label_offset;
  int last_wave_slot;

  // jobs whose retirement is awaited
  int watch_tag[$];
  int watch_place[$];
  longint watch_due[$];
  longint watch_commit[$];
  longint watch_start[$];
  bit watch_done[$];
  bit watching;
  int records_seen;

  function new(vif_t vif, string name);
    int v;
    super.new(vif, name);
    label_step = 64;
    stop_on_stall = 1;
    if ($value$plusargs("progress_cycles=%d", v)) begin
      settle_cycles = v;
      job_cycles = v;
    end
    void'($value$plusargs("far_past=%d", far_past));
    void'($value$plusargs("segments=%d", segments));
    if ($value$plusargs("far_ahead=%d", v)) far_ahead = v != 0;
    if ($value$plusargs("fft_change=%d", v)) fft_change = v != 0;
    if ($value$plusargs("tl_stop=%d", v)) tl_stop = v != 0;
    pending_cycles = settle_cycles;
  endfunction

  // the loops are off unless +loop_en asks for them
  virtual function void configure();
    int v;
    super.configure();
    loop_en = 0;
    if ($value$plusargs("loop_en=%d", v)) loop_en = v;
  endfunction

  virtual function bit drawn();
    return 1;
  endfunction

  virtual function int wave_slots();
    return last_wave_slot + 2;
  endfunction

  virtual function bit first_symbol_checked(int k);
    return on_grid[k] && checked[k];
  endfunction

  // waveform symbol whose CP or body holds the index
  function int flat_at(longint index);
    int f = 0;
    while (flat_start(f + 1) <= index) f++;
    return f;
  endfunction

  // a GO in the CP or the body of a symbol with even chance
  function longint go_in(int f);
    int cp = cp_samples(f % 14);
    return flat_start(f) + (rng.chance(50) ? rng.range(0, cp - 1) : rng.range(cp, cp + (1 << log2) - 1));
  endfunction

  function longint log_uniform(longint low, longint high);
    real u = $itor(rng.range(0, 1000)) / 1000.0;
    if (high <= low) return low;
    return longint'($exp($ln($itor(low)) + u * ($ln($itor(high)) - $ln($itor(low)))));
  endfunction

  function void add_action(int kind, longint at, int arg);
    act_kind.push_back(kind);
    act_at.push_back(at);
    act_arg.push_back(arg);
    act_pace.push_back(2.9 + $itor(rng.range(0, 21)) / 10.0);
  endfunction

  // a placement on the waveform's grid, gap symbols after the one the GO falls in, with its DMRS
  // in the placed symbol or one or two later
  function int add_near(longint go, int gap, bit check, string why);
    int k = place_flat.size();
    int g = flat_at(go);
    int f = g + gap;
    if (f % 14 > 11) f = (f / 14 + 1) * 14;
    add_on_grid(g, int'(go - flat_start(g)), f, int'(rng.range(0, 12 - f % 14 < 2 ? 12 - f % 14 : 2)));
    checked.push_back(check);
    refuse.push_back(0);
    purpose.push_back(why);
    add_action(ACT_PLACE, go, k);
    label_offset = label_step * (k + 1);
    last_wave_slot = f / 14;
    return f;
  endfunction

  function void add_off(longint go, longint index, string why, bit refused = 0, int sym = -1);
    int k = place_flat.size();
    add_off_grid(int'(go), index, sym < 0 ? int'(rng.range(0, 13)) : sym);
    checked.push_back(0);
    refuse.push_back(refused);
    purpose.push_back(why);
    add_action(ACT_PLACE, go, k);
  endfunction

  // The samples stop at the GO, so sv_index is the index before it. A distance of 16 N or more
  // behind sv_index is refused, exactly 16 N one time in four.
  function void add_refused(longint go);
    longint n16 = 16 << log2;
    longint behind = rng.chance(25) ? n16 : log_uniform(n16, far_past);
    add_off(go, go - 1 - behind, "refused, 16 N or more in the past", 1);
  endfunction

  // Segments follow one another a waveform slot apart at least, so the jobs of the last
  // placement have all their windows started before the next GO, and a GO reuses the epoch of
  // a placement one slot old or older.
  function void plan_sequence();
    int w = 1;
    bit grid = 1;
    int f;
    scs = 1;
    log2 = 8;
    backoff = 3;
    lead = 600;
    for (int n = 0; n < segments; n++) begin
      int roll = int'(rng.range(0, 99));
      int kind = roll < 25 ? SEG_NEAR : roll < 47 ? SEG_AHEAD : roll < 62 ? SEG_PAST :
          roll < 74 ? SEG_CP : roll < 84 ? SEG_STOP : SEG_FFT;
      if ((kind == SEG_AHEAD && !far_ahead) || (kind == SEG_PAST && far_past == 0)) kind = SEG_NEAR;
      if ((kind == SEG_STOP && !tl_stop) || (kind == SEG_FFT && (!fft_change || !grid)))
        kind = SEG_NEAR;

      // every sequence has a GO into the past and one in a cyclic prefix
      if (n == segments - 3 && segment_count[SEG_CP] == 0) kind = SEG_CP;
      if (n == segments - 2 && segment_count[SEG_PAST] == 0 && far_past > 0) kind = SEG_PAST;
      if (n == segments - 1) kind = SEG_NEAR;
      segment_count[kind]++;
      case (kind)
        SEG_NEAR: begin
          int gap = rng.chance(25) ? int'(rng.range(4, 12)) : int'(rng.range(2, 3));
          f = add_near(go_in(14 * w + int'(rng.range(0, 8))), gap, 1, "near");
          w = f / 14 + 1;
          grid = 1;
        end

        // one or two placements far ahead, then the correction
        SEG_AHEAD: begin
          int g = 14 * w + int'(rng.range(0, 5));
          longint go = go_in(g);
          longint last_go = go;
          repeat (rng.chance(30) ? 2 : 1) begin
            add_off(go, go + log_uniform(6 * ((1 << log2) + cp_samples(1)), 1 << 20), "far ahead");
            last_go = go;
            go += rng.range(40, 120);
          end
          go = go_in(g + int'(rng.range(1, 2)));
          if (go < last_go + 40) go = last_go + 40 + rng.range(0, 100);
          f = add_near(go, int'(rng.range(2, 3)), 1, "correction");
          w = f / 14 + 1;
          grid = 1;
        end

        // A placement one to seven symbols into the past puts symbol 0 on the start of the
        // slot that the GO falls in, so that the old and the placed windows and regions meet on
        // the grid and the catch-up ends before the event of symbol 13. A late estimate that
        // reaches fi_loops around a LOOPS record, or whose region begins within a few vectors of
        // the cycle in which fi_cpml could take its event, depends on cycles that the model does
        // not follow. A GO refused 16 N or more in the past follows once the catch-up is over.
        SEG_PAST: begin
          if (!grid) begin
            f = add_near(go_in(14 * w + int'(rng.range(0, 8))), int'(rng.range(2, 3)), 1, "near");
            w = f / 14 + 1;
          end
          add_off(go_in(14 * w + int'(rng.range(1, 7))), flat_start(14 * w), "past", 0, 0);
          if (far_past >= 16 << log2) add_refused(go_in(14 * w + int'(rng.range(10, 12))));
          w++;
          grid = 0;
        end

        // GO 1 to 4 samples into the CP of a symbol of the grid, after the next symbol is
        // announced, and PLACE_INDEX in that CP at most 6 samples after its start, so that the
        // two placed events join both old ones in fi_fft and fi_cpml. At 8 cycles a vector the
        // second placed event leaves before the old window starts.
        SEG_CP: begin
          longint go;
          int g = int'(rng.range(1, 4));
          if (!grid) begin
            f = add_near(go_in(14 * w + int'(rng.range(0, 8))), int'(rng.range(2, 3)), 1, "near");
            w = f / 14 + 1;
          end
          go = flat_start(14 * w + int'(rng.range(1, 11))) + g;
          add_off(go, go + rng.range(0, 6 - g), "in a CP");
          act_pace[act_pace.size()-1] = 8.0;
          w++;
          grid = 0;
        end

        SEG_STOP: begin
          add_action(ACT_STOP, go_in(14 * w + int'(rng.range(0, 12))), 0);
          w++;
          grid = 0;
        end

        // The larger size applies from the next slot, which spans two or four waveform slots,
        // so the smaller size is back on the waveform's grid. The GO falls in the last long
        // window or within two symbols after the boundary. While N = 256 is armed, a GO between
        // 16 x 256 and 16 N of the long slot behind is refused, because fi_ctrl measures with
        // the smaller of the active and the armed size (design review PR4).
        default: begin
          int size = int'(rng.range(9, 10));
          int span = 1 << (size - 8);
          int label = w + label_offset;
          longint boundary = flat_start(14 * (w + 1 + span));
          longint last_symbol = (1 << size) + (9 << (size - 7));
          longint go;
          add_action(ACT_ARM, flat_start(14 * w + 3) + 100, size);
          add_action(ACT_ARM, flat_start(14 * (w + 1)) + span * 1000, log2);
          if (far_past > 0) begin
            longint at = flat_start(14 * (w + 1)) + span * 1000 + rng.range(200, 2000);
            longint behind = rng.range(16 << log2, (16 << size) - 1);
            add_off(at, at - 1 - behind, "refused against the armed N = 256", 1);
          end
          numer_slot.push_back(label + 1);
          numer_log2.push_back(size);
          numer_slot.push_back(label + 2);
          numer_log2.push_back(log2);
          if (rng.chance(50)) go = boundary - last_symbol + 30 + rng.range(0, last_symbol - 40);
          else go = boundary + rng.range(0, 2 * cp_samples(1) + 2 * (1 << log2));
          f = add_near(go, int'(rng.range(2, 3)), 0, $sformatf("after N = %0d", 1 << size));
          w = f / 14 + 1;
          grid = 1;
        end
      endcase
    end
  endfunction

  function void watch_job(int tag, int k, int wave_slot, longint commit);
    if (tag < 0) return;
    watch_tag.push_back(tag);
    watch_place.push_back(k);
    watch_due.push_back(window_start(wave_slot, 13) + (1 << log2));
    watch_commit.push_back(commit);
    watch_start.push_back(-1);
    watch_done.push_back(0);
  endfunction

  // A job is awaited from the cycle in which the lanes have delivered its last window.
  task automatic watch_jobs();
    forever begin
      longint now;
      env.cycles(200);
      if (!watching) break;
      now = longint'(vif.cycle);
      for (; records_seen < env.meas.records.size(); records_seen++) begin
        fi_record r = env.meas.records[records_seen];
        bit matched = 0;
        if (r.rtype() != `FI_REC_JOB) continue;
        foreach (watch_tag[i])
          if (!matched && !watch_done[i] && watch_tag[i] == r.tag() &&
              longint'(r.cycle) >= watch_commit[i]) begin
            watch_done[i] = 1;
            matched = 1;
          end
      end
      foreach (watch_tag[i]) begin
        if (watch_done[i]) continue;
        if (watch_start[i] < 0 && env.rx.beat[0] >= watch_due[i]) watch_start[i] = now;
        if (watch_start[i] >= 0 && now - watch_start[i] > job_cycles) stalled_job(i);
      end
    end
  endtask

  // what the job left on m_eq and m_meas since its commit
  function void stalled_job(int i);
    int k = watch_place[i];
    int slot = k < 0 ? 0 : place_slot[k];
    int packets = 0;
    int drops = 0;
    foreach (env.eq.beats[b])
      if (env.eq.beats[b].last && env.eq.beats[b].cycle >= watch_commit[i] &&
          int'(env.eq.beats[b].user[21:18]) == watch_tag[i])
        packets++;
    foreach (env.meas.records[r])
      if (fi_rec_check::is_error(env.meas.records[r], ERRREC_PAGE_DROP) &&
          int'(env.meas.records[r].word[1][15:0]) == slot)
        drops++;
    fi_log::fatal($sformatf(
                  "job of tag %0d in slot %0d (%s) not retired %0d cycles after its last window at index %0d: %0d m_eq packets, %0d page drops of its slot",
                  watch_tag[i], slot,
                  k < 0 ? "first placement" : $sformatf("placement %0d, %s", k + 1, purpose[k]),
                  job_cycles, watch_due[i], packets, drops));
  endfunction

  // With the samples stopped, TL_POS before the GO shows the timeline that a refused GO leaves
  // running, and PLACE_PAST is cleared so that its bit and irq_error tell this GO.
  virtual task automatic before_go(int k);
    bit [31:0] v;
    if (on_grid[k] || place_index[k] >= go_index[k]) return;
    read_tl(v);
    tl_before = v;
    fw.wr(R_ERR_STATUS, 32'd1 << ERR_PLACE_PAST);
    env.cycles(4);
    fi_log::check(!vif.irq_error, "irq_error still high after PLACE_PAST was cleared");
  endtask

  // A GO into the past sets PLACE_PAST and irq_error exactly when it lies 16 N or more behind.
  // The refused one leaves TL_POS as it was, and with the samples stopped no event follows.
  task automatic check_past(int k);
    bit [31:0] v;
    if (place_index[k] >= go_index[k]) return;
    fw.rd(R_ERR_STATUS, v);
    fi_log::check(v[ERR_PLACE_PAST] == refuse[k], $sformatf(
                  "placement %0d, %0d samples in the past: ERR_STATUS %08h", k + 1,
                  go_index[k] - 1 - place_index[k], v));
    fi_log::check(vif.irq_error == refuse[k], $sformatf(
                  "placement %0d: irq_error %0d with the PLACE_PAST enable", k + 1, vif.irq_error));
    if (!refuse[k]) return;
    refusals++;
    read_tl(v);
    fi_log::check(v == tl_before, $sformatf(
                  "placement %0d refused: TL_POS %08h, before the GO %08h", k + 1, v, tl_before));
  endtask

  task automatic stop_at(longint index);
    bit [31:0] v;
    pause_at(index);
    fw.wr(R_CTRL, 32'd4);
    add_step(4, paused_at, 0, 0, 0);
    fi_log::info($sformatf("TL_STOP at index %0d", paused_at));
    env.cycles(150);
    read_tl(v);
  endtask

  task automatic arm_at(longint index, int size);
    bit [1:0] resp;
    pause_at(index);
    fw.wr(R_SH_NUMER, fw.numer(scs, size, n_prb));
    fw.arm(resp);
    add_step(5, paused_at, size, 0, 0);
    fi_log::check(resp == RESP_OKAY, $sformatf("arm of N = %0d refused", 1 << size));
    fi_log::info($sformatf("N = %0d armed at index %0d", 1 << size, paused_at));
  endtask

  virtual task automatic model_setup();
    super.model_setup();
    foreach (numer_slot[i]) fm_top_numer_at(numer_slot[i], scs, numer_log2[i]);
  endtask

  task run();
    int len;
    round = 0;
    clear_round();
    plan_sequence();
    configure();
    build_wave(len);
    env.rx.wave_len = len;
    env.rx.pace = 3.0;
    env.eq.ready_pct = 100;
    paused_at = -1;
    fi_log::info($sformatf(
                 "%0d segments: %0d near, %0d far ahead, %0d past, %0d in a CP, %0d stops, %0d FFT-size changes; %0d slots, bounds %0d cycles for a GO and %0d for a job",
                 segments, segment_count[SEG_NEAR], segment_count[SEG_AHEAD], segment_count[SEG_PAST],
                 segment_count[SEG_CP], segment_count[SEG_STOP], segment_count[SEG_FFT], nslots,
                 settle_cycles, job_cycles));
    setup_dut();
    fw.wr(R_ERR_ENABLE, 32'd1 << ERR_PLACE_PAST);
    foreach (acc_tags[j]) watch_job(acc_tags[j], -1, 0, longint'(vif.cycle));
    records_seen = 0;
    watching = 1;
    fork
      watch_jobs();
    join_none

    foreach (act_kind[i]) begin
      int k = act_arg[i];
      env.rx.pace = act_pace[i];
      case (act_kind[i])
        ACT_PLACE: begin
          fi_log::info($sformatf("placement %0d: %s", k + 1, purpose[k]));
          place(k);
          if (on_grid[k]) watch_job(job_tag[k], k, place_flat[k] / 14, commit_cycle[k]);
          if (!on_grid[k]) check_past(k);
        end
        ACT_STOP: stop_at(act_at[i]);
        default: arm_at(act_at[i], k);
      endcase
    end
    env.rx.run_to(len, 20 * len + 10000);
    drain();
    watching = 0;
    check_round(len);
    fi_log::check(fm_top_refused() == refusals, $sformatf(
                  "%0d GOs refused, model %0d", refusals, fm_top_refused()));
    fi_log::info($sformatf("%0d placements, %0d page drops", place_flat.size(), drop_count));
  endtask
endclass
