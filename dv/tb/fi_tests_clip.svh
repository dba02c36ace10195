// short clip bursts after the FFT window of data symbols at N = 256 and the real sample rate of
// 30 kHz, which reach the clip count only after the last page word is written
class fi_test_clip_backoff extends fi_test_pdsch;
  int hold_symbols;
  bit at_end;
  int burst_pct;
  int burst_sym[$];
  int burst_first[$];
  int burst_len[$];

  function new(vif_t vif, string name);
    super.new(vif, name);
    burst_pct = 80;
    at_end = name != "clip_ready_b";
    case (name)
      "clip_stall_a": hold_symbols = 6;
      "clip_stall_b": hold_symbols = 8;
      "clip_stall_c": hold_symbols = 10;
      default: hold_symbols = 0;
    endcase
    plan_bursts();
  endfunction

  virtual function void configure();
    fi_desc d;
    log2 = 8;
    scs = 1;
    n_prb = 17;
    nslots = 2;
    backoff = 14;
    rx_pace = 46.875;
    ready_pct = 100;
    level_db = 18.0;
    case (name)
      "clip_stall_a", "clip_stall_c", "clip_ready_a": clip_thr = 2;
      "clip_ready_b": begin
        clip_thr = 3;
        backoff  = 10;
      end
      default: clip_thr = 3;
    endcase
    d = pdsch(1, 2, 0, 14'h0004, 0, 17);
    jobs.push_back(d);
    qm.push_back(6);
    super.configure();
  endfunction

  // one past the last sample of a symbol of slot 0
  function longint symbol_end(int sym);
    return window_start(0, sym) + backoff + (1 << log2);
  endfunction

  // first data symbol after the last RS symbol, whose estimates are ready before its page
  function int first_free();
    int last_rs = 0;
    for (int l = 0; l < 14; l++) if (jobs[0].rs_mask[l]) last_rs = l;
    for (int l = last_rs + 1; l < 14; l++) if (jobs[0].data_mask[l]) return l;
    return -1;
  endfunction

  // Bursts of 2 to 4 samples inside the last BACKOFF samples of most data symbols. The first
  // data symbol that waits for no estimate always gets one of at least CLIP_THR samples, ending
  // 0 to 2 samples before the symbol's last sample.
  function void plan_bursts();
    int free_sym = first_free();
    for (int l = 0; l < 14; l++) begin
      int len;
      int gap;
      bit must = l == free_sym;
      if (!jobs[0].data_mask[l]) continue;
      if (!must && !rng.chance(burst_pct)) continue;
      len = must ? rng.range(clip_thr, 4) : rng.range(2, 4);
      gap = must || at_end ? rng.range(0, 2) : rng.range(0, backoff - len);
      burst_sym.push_back(l);
      burst_first.push_back(int'(symbol_end(l)) - gap - len);
      burst_len.push_back(len);
    end
  endfunction

  virtual function void build_extra();
    foreach (burst_sym[b]) begin
      longint window_last = window_start(0, burst_sym[b]) + (1 << log2) - 1;
      longint symbol_last = symbol_end(burst_sym[b]) - 1;
      fi_wave_full_scale(burst_first[b], burst_len[b]);
      fi_log::info($sformatf(
                   "symbol %0d: samples %0d to %0d at full scale, window ends at %0d, symbol at %0d",
                   burst_sym[b],
                   burst_first[b],
                   burst_first[b] + burst_len[b] - 1,
                   window_last,
                   symbol_last
                   ));
    end
  endfunction

  // m_eq_tready low from the start, released a number of symbols after the first beat
  task automatic actions();
    int symbol = (1 << log2) + (1 << log2) / 128 * 9;
    longint first;
    longint release_at;
    if (hold_symbols == 0) return;
    env.eq.hold = 1;
    while (!vif.eq_tvalid && env.rx.beat[0] < env.rx.wave_len) @(posedge vif.aclk);
    first = env.rx.beat[0];
    fi_log::check(vif.eq_tvalid, "no m_eq beat to hold off");
    release_at = first + hold_symbols * symbol;
    fi_log::check(release_at < env.rx.wave_len, "the hold of m_eq outlasts the samples");
    at_sample(release_at < env.rx.wave_len ? release_at : env.rx.wave_len);
    env.eq.hold = 0;
    fi_log::info($sformatf("m_eq held off from vector %0d to %0d", first, env.rx.beat[0]));
  endtask

  // Clipped samples of every data symbol, counted from the samples sent, give the clip flag of
  // the rule, and the model must agree on each element. At least one symbol must get its flag
  // only from a burst after its FFT window.
  virtual task automatic check_more();
    int exercised = 0;
    int dropped = fm_top_job_summary(0, 3);
    for (int k = 0; k < fm_top_npackets(); k++) begin
      int info = fm_top_packet(k);
      int sym = (info >> 4) & 15;
      int nbeats = info >> 8;
      longint start = symbol_start(0, sym);
      longint window = window_start(0, sym);
      int in_symbol[4] = '{0, 0, 0, 0};
      int in_window[4] = '{0, 0, 0, 0};
      bit due = 0;
      bit window_due = 0;
      int flagged = 0;
      bit late_burst = 0;
      for (longint n = start; n < symbol_end(sym); n++)
      for (int a = 0; a < 4; a++) begin
        bit [31:0] s = 32'(fi_wave_sample(a, int'(n)));
        if (s[15:0] == 16'h7fff || s[15:0] == 16'h8000 || s[31:16] == 16'h7fff ||
              s[31:16] == 16'h8000) begin
          in_symbol[a]++;
          if (n >= window && n < window + (1 << log2)) in_window[a]++;
        end
      end
      for (int a = 0; a < 4; a++) begin
        due |= in_symbol[a] >= clip_thr;
        window_due |= in_window[a] >= clip_thr;
      end
      for (int b = 0; b < nbeats; b++) begin
        longint data;
        int user;
        int last;
        fm_top_beat(k, b, data, user, last);
        if (user[`FI_EQU_CLIP_LSB]) flagged++;
      end
      foreach (burst_sym[b])
      if (burst_sym[b] == sym && burst_first[b] >= window + (1 << log2)) late_burst = 1;
      if (dropped[sym]) continue;
      fi_log::check(flagged == (due ? nbeats : 0), $sformatf(
                    "symbol %0d: %0d clipped samples on antennas 0 to 3 (%0d %0d %0d %0d), threshold %0d, model clip flag on %0d of %0d beats",
                    sym,
                    in_symbol.sum(),
                    in_symbol[0],
                    in_symbol[1],
                    in_symbol[2],
                    in_symbol[3],
                    clip_thr,
                    flagged,
                    nbeats
                    ));
      if (late_burst && due && !window_due && nbeats > 0 && flagged == nbeats) exercised++;
    end
    fi_log::info($sformatf(
                 "%0d data symbols flagged only by samples after their FFT window", exercised));
    fi_log::check(exercised > 0,
                  "no data symbol whose clip flag comes only from samples after its FFT window");
  endtask
endclass
