`timescale 1ns / 1ps
`include "fi_defs.vh"

package fft_tb_pkg;

  localparam int NPAGE = `FI_NPAGE;
  localparam int NREADER = `FI_NREADER;
  localparam int WATCHDOG_CYCLES = 700000;
  localparam int DRAIN_CYCLES = 60000;
  localparam int LATENCY_MARGIN = 80;
  localparam int FLUSH_CYCLES = 8;
  // one cycle, so a page that the flush fails to discard cannot complete unseen inside it
  localparam int FLUSH_WAIT_CYCLES = 1;
  localparam int RESET_CYCLES = 6;
  localparam int PLACE_DELAY = 7;

  // segment modes and actions, as written by gen_fft_cases.py
  localparam int MODE_NORMAL = 0;
  localparam int MODE_ARB = 1;
  localparam int MODE_HOLD = 2;
  localparam int ACT_NONE = 0;
  localparam int ACT_FLUSH = 1;
  localparam int ACT_RESET = 2;
  localparam int ACT_FLUSH_WAIT = 3;
  localparam int GAP_FAST = 1;
  localparam int GAP_REAL = 2;
  localparam int CLIPS_MAX = 3;
  // the clip flags of a page are final three cycles after the last vector of its symbol
  localparam int CLIP_FINAL_CYCLES = 3;

  typedef enum int {
    SYM_PENDING,
    SYM_STARTED,
    SYM_DROPPED,
    SYM_WRITTEN,
    SYM_ABORTED
  } sym_state_e;

  // named checks, each printed once at the end
  class Report;
    int hits[string];
    int fails[string];
    string order[$];

    function void check(string name, bit ok, string what = "");
      if (!hits.exists(name)) begin
        hits[name]  = 0;
        fails[name] = 0;
        order.push_back(name);
      end
      hits[name]++;
      if (!ok) begin
        fails[name]++;
        if (fails[name] <= 5) $display("ERROR %s: %s", name, what);
      end
    endfunction

    function void expect_seen(string name, int minimum);
      int seen;
      seen = hits.exists(name) ? hits[name] : 0;
      if (seen < minimum) begin
        if (!hits.exists(name)) begin
          hits[name]  = 0;
          fails[name] = 0;
          order.push_back(name);
        end
        fails[name]++;
        $display("ERROR %s: exercised %0d times, expected at least %0d", name, seen, minimum);
      end
    endfunction

    function void summary();
      int passed;
      int failed;
      passed = 0;
      failed = 0;
      foreach (order[i]) begin
        if (fails[order[i]] == 0) begin
          $display("TEST %s PASS (%0d checks)", order[i], hits[order[i]]);
          passed++;
        end else begin
          $display("TEST %s FAIL (%0d of %0d checks)", order[i], fails[order[i]], hits[order[i]]);
          failed++;
        end
      end
      $display("fft-sim: %0d passed, %0d failed", passed, failed);
    endfunction
  endclass

  class Segment;
    int unsigned first;
    int count;
    int offset;
    int mode;
    int action;
    int gap;
    int place;
    int lag;
    int syms[$];
  endclass

  class ClipReport;
    longint due;
    int flags;
    int slot;
    int sym;
  endclass

  class SymbolRec;
    int id;
    int seg;
    int log2;
    int scs;
    int cp;
    int backoff;
    int n_prb;
    int ramp;
    int cpe;
    int slot;
    int sym;
    int unsigned start;
    int exps[4];
    int word_offset;
    int nclip;
    int unsigned clip_at[CLIPS_MAX];
    int clip_flags[CLIPS_MAX];
    bit late;
    sym_state_e state;
    int page;
    longint last_sample_cycle;
    longint end_cycle;
    int jobs_left;
    logic [4*6-1:0] start_exps;

    function int unsigned window();
      return start + cp - backoff;
    endfunction

    function int nfft();
      return 1 << log2;
    endfunction

    function int words();
      return 12 * n_prb;
    endfunction

    function int unsigned last_index();
      return start + cp + nfft() - 1;
    endfunction

    // OR of every clip report of the symbol
    function int clip_all();
      int flags = 0;
      for (int c = 0; c < nclip; c++) flags |= clip_flags[c];
      return flags;
    endfunction
  endclass

  class ReadJob;
    SymbolRec sym;
    int page;
    int next_addr;
    int returned;
    bit probe;
  endclass

  class FftEnv;
    virtual fft_if vif;
    Report rep;
    Segment segs[$];
    SymbolRec syms[$];
    logic [127:0] samples[$];
    logic [127:0] words[$];
    int dump_fd;

    longint cycle;
    bit verbose;

    // stimulus position
    int seg_index;
    int phase;
    int unsigned cur_index;
    int gap_left;
    int ev_next;
    int action_left;
    int action_start;
    int settle_left;
    longint probe_cycle;
    bit in_reset;
    bit in_flush;

    // fi_ctrl stand-in
    int held[NPAGE];
    bit hold_page[NPAGE];
    bit busy[NPAGE];
    logic [NPAGE-1:0] free_now;
    logic [NPAGE-1:0] free_prev;
    int arb_prev_sym;

    // readers
    ReadJob jobs[NREADER][$];
    int inflight[NREADER][$];
    int last_winner;

    // clip reports on their way, and each valid header as page_written_valid showed it
    ClipReport clips_due[$];
    logic [`FI_HDR_W-1:0] hdr_seen[NPAGE];
    bit hdr_kept[NPAGE];

    // a page left waiting for its last vector by a flush, watched until it is claimed again
    SymbolRec waiting;
    int waiting_page;
    longint waiting_end;
    bit waiting_covered;

    localparam int PH_SEGMENT = 0;
    localparam int PH_ACTION = 1;
    localparam int PH_HOLD_WAIT = 2;
    localparam int PH_SETTLE = 3;
    localparam int PH_END = 4;
    localparam int PH_QUIESCE = 5;

    function new(virtual fft_if vif, string cases, string dump);
      this.vif = vif;
      rep = new();
      verbose = $test$plusargs("verbose");
      load(cases);
      dump_fd = $fopen(dump, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump);
    endfunction

    function void load(string cases);
      int fd;
      int n;
      int code;
      logic [127:0] value;
      fd = $fopen({cases, "/segments.txt"}, "r");
      if (fd == 0) $fatal(1, "missing %s/segments.txt", cases);
      code = $fscanf(fd, "%d", n);
      for (int i = 0; i < n; i++) begin
        Segment seg = new();
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            seg.first,
            seg.count,
            seg.offset,
            seg.mode,
            seg.action,
            seg.gap,
            seg.place,
            seg.lag
        );
        if (code != 8) $fatal(1, "bad segment line %0d", i);
        segs.push_back(seg);
      end
      $fclose(fd);

      fd = $fopen({cases, "/symbols.txt"}, "r");
      if (fd == 0) $fatal(1, "missing %s/symbols.txt", cases);
      code = $fscanf(fd, "%d", n);
      for (int i = 0; i < n; i++) begin
        SymbolRec s = new();
        int late;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            s.seg,
            s.log2,
            s.scs,
            s.cp,
            s.backoff,
            s.n_prb,
            s.ramp,
            s.cpe,
            s.slot,
            s.sym,
            s.start,
            s.exps[0],
            s.exps[1],
            s.exps[2],
            s.exps[3],
            s.word_offset,
            s.nclip,
            s.clip_at[0],
            s.clip_flags[0],
            s.clip_at[1],
            s.clip_flags[1],
            s.clip_at[2],
            s.clip_flags[2],
            late
        );
        if (code != 24) $fatal(1, "bad symbol line %0d", i);
        s.id = i;
        s.late = late[0];
        s.state = SYM_PENDING;
        s.page = -1;
        s.end_cycle = -1;
        syms.push_back(s);
        segs[s.seg].syms.push_back(i);
      end
      $fclose(fd);

      fd = $fopen({cases, "/samples.hex"}, "r");
      if (fd == 0) $fatal(1, "missing %s/samples.hex", cases);
      while ($fscanf(fd, "%h", value) == 1) samples.push_back(value);
      $fclose(fd);

      fd = $fopen({cases, "/words.hex"}, "r");
      if (fd == 0) $fatal(1, "missing %s/words.hex", cases);
      while ($fscanf(fd, "%h", value) == 1) words.push_back(value);
      $fclose(fd);
      $display("loaded %0d segments, %0d symbols, %0d vectors, %0d words", segs.size(),
               syms.size(), samples.size(), words.size());
    endfunction

    // main loop: drive after the clock edge, sample before the next one
    task run();
      vif.aresetn = 1'b0;
      idle_inputs();
      vif.page_free = '1;
      free_now = '1;
      free_prev = '1;
      cycle = 0;
      last_winner = 2;
      arb_prev_sym = -1;
      repeat (RESET_CYCLES) @(posedge vif.aclk);
      #1;
      vif.aresetn = 1'b1;
      seg_index   = 0;
      start_segment();
      forever begin
        #7;
        sample ();
        @(posedge vif.aclk);
        #1;
        cycle++;
        if (phase == PH_END) break;
        if (cycle > WATCHDOG_CYCLES) begin
          rep.check("watchdog", 1'b0, $sformatf(
                    "stopped at cycle %0d in segment %0d", cycle, seg_index));
          break;
        end
        drive();
      end
      finish();
    endtask

    function void idle_inputs();
      vif.flush = 1'b0;
      vif.sv_valid = 1'b0;
      vif.sv_data = '0;
      vif.sv_index = '0;
      vif.tl_valid = 1'b0;
      vif.tl_event = '0;
      vif.clip_valid = 1'b0;
      vif.clip_flags = '0;
      vif.clip_sym = '0;
      vif.clip_slot = '0;
      vif.rd_valid = '0;
      vif.rd_page = '0;
      vif.rd_addr = '0;
    endfunction

    function void start_segment();
      Segment seg;
      phase = PH_SEGMENT;
      seg = segs[seg_index];
      cur_index = seg.first;
      gap_left = 0;
      ev_next = 0;
      arb_prev_sym = -1;
    endfunction

    // drive

    function void drive();
      vif.sv_valid = 1'b0;
      vif.tl_valid = 1'b0;
      vif.clip_valid = 1'b0;
      free_prev = free_now;
      case (phase)
        PH_SEGMENT: drive_segment();
        PH_ACTION: drive_action();
        PH_HOLD_WAIT: drive_hold_wait();
        PH_QUIESCE: begin
          if (all_done()) begin
            start_segment();
            drive_segment();
          end
        end
        PH_SETTLE: begin
          if (settle_left > 0) settle_left--;
          else next_segment();
        end
        default: ;
      endcase
      drive_late_clips();
      for (int p = 0; p < NPAGE; p++) free_now[p] = (held[p] == 0) && !hold_page[p];
      vif.page_free = free_now;
      drive_readers();
    endfunction

    function void next_segment();
      seg_index++;
      if (seg_index >= segs.size()) begin
        phase = PH_END;
      end else if (segs[seg_index].mode == MODE_ARB) begin
        // readers start together on every page of this segment
        phase = PH_QUIESCE;
      end else begin
        start_segment();
        drive_segment();
      end
    endfunction

    function bit all_done();
      foreach (syms[i]) begin
        if (syms[i].seg < seg_index && (syms[i].state == SYM_PENDING || syms[i].state == SYM_STARTED))
          return 0;
      end
      for (int r = 0; r < NREADER; r++) if (jobs[r].size() > 0) return 0;
      return 1;
    endfunction

    function void drive_segment();
      Segment seg;
      seg = segs[seg_index];
      if (cur_index == seg.first + seg.count) begin
        end_segment();
        return;
      end
      if (gap_left > 0) begin
        gap_left--;
        return;
      end
      vif.sv_valid = 1'b1;
      vif.sv_index = cur_index;
      begin
        int position;
        position = seg.offset + int'(cur_index - seg.first);
        vif.sv_data = samples[position];
      end
      announce(seg);
      clip_reports(seg);
      foreach (seg.syms[k]) begin
        SymbolRec s = syms[seg.syms[k]];
        if (cur_index == s.window() + s.nfft() - 1) s.last_sample_cycle = cycle;
        if (cur_index == s.last_index()) s.end_cycle = cycle;
      end
      if (waiting != null && cur_index == waiting.last_index()) waiting_end = cycle;
      cur_index++;
      case (seg.gap)
        GAP_FAST: gap_left = 1;
        // 7.68 Msps at 360 MHz, a vector every 46.875 cycles
        GAP_REAL: gap_left = (cur_index % 8 == 0) ? 45 : 46;
        default:  gap_left = 1 + ($urandom % 2);
      endcase
    endfunction

    // The event of symbol n+1 goes out with the vector at the start of symbol n. The first
    // event of a placement goes out PLACE_DELAY vectors into the cp of the symbol before the
    // one announced last, so that it finds two events waiting.
    function void announce(Segment seg);
      SymbolRec s;
      bit go;
      if (ev_next >= seg.syms.size()) return;
      s = syms[seg.syms[ev_next]];
      if (ev_next == 0) go = s.late ? (cur_index == s.window() + 2) : 1'b1;
      else if (ev_next == seg.place)
        go = int'(cur_index - syms[seg.syms[ev_next-2]].start) >= PLACE_DELAY;
      else go = int'(cur_index - syms[seg.syms[ev_next-1]].start) >= 0;
      if (!go) return;
      rep.check("events_room", vif.events_room, $sformatf("no room for the event of symbol %0d",
                                                          s.id));
      if (ev_next == seg.place) rep.check("place_in_cp", 1'b1);
      vif.tl_valid = 1'b1;
      vif.tl_event = '0;
      vif.tl_event[`FI_TL_START_LSB+:32] = s.start;
      vif.tl_event[`FI_TL_CP_LSB+:`FI_CP_W] = s.cp[`FI_CP_W-1:0];
      vif.tl_event[`FI_TL_LOG2_LSB+:`FI_FFT_LOG2_W] = s.log2[`FI_FFT_LOG2_W-1:0];
      vif.tl_event[`FI_TL_SCS_LSB] = s.scs[0];
      vif.tl_event[`FI_TL_SYM_LSB+:`FI_SYM_W] = s.sym[`FI_SYM_W-1:0];
      vif.tl_event[`FI_TL_SLOT_LSB+:`FI_SLOT_W] = s.slot[`FI_SLOT_W-1:0];
      vif.tl_event[`FI_TL_RAMP_LSB+:`FI_RAMP_W] = s.ramp[`FI_RAMP_W-1:0];
      vif.tl_event[`FI_TL_CPE_LSB+:16] = s.cpe[15:0];
      vif.tl_event[`FI_TL_BACKOFF_LSB+:`FI_BACKOFF_W] = s.backoff[`FI_BACKOFF_W-1:0];
      vif.tl_event[`FI_TL_NPRB_LSB+:`FI_PRB_W] = s.n_prb[`FI_PRB_W-1:0];
      vif.tl_event[`FI_TL_EPOCH_LSB+:`FI_EPOCH_W] = s.id[`FI_EPOCH_W-1:0];
      ev_next++;
    endfunction

    function void clip_reports(Segment seg);
      foreach (seg.syms[k]) begin
        SymbolRec s = syms[seg.syms[k]];
        for (int c = 0; c < s.nclip; c++) begin
          if (cur_index == s.clip_at[c]) begin
            ClipReport report = new();
            report.due   = cycle + seg.lag;
            report.flags = s.clip_flags[c];
            report.slot  = s.slot;
            report.sym   = s.sym;
            clips_due.push_back(report);
          end
        end
      end
    endfunction

    // a report leaves with its vector, or seg.lag cycles later as from fi_ingress
    function void drive_late_clips();
      for (int k = clips_due.size() - 1; k >= 0; k--) begin
        ClipReport report = clips_due[k];
        if (report.due != cycle) continue;
        if (vif.clip_valid) $fatal(1, "two clip reports in cycle %0d", cycle);
        vif.clip_valid = 1'b1;
        vif.clip_flags = report.flags[3:0];
        vif.clip_sym   = report.sym[`FI_SYM_W-1:0];
        vif.clip_slot  = report.slot[`FI_SLOT_W-1:0];
        clips_due.delete(k);
      end
    endfunction

    function void end_segment();
      Segment seg;
      seg = segs[seg_index];
      case (seg.action)
        ACT_FLUSH, ACT_FLUSH_WAIT: begin
          if (seg.action == ACT_FLUSH_WAIT) flush_waiting(seg);
          phase = PH_ACTION;
          action_left = (seg.action == ACT_FLUSH_WAIT) ? FLUSH_WAIT_CYCLES - 1 : FLUSH_CYCLES;
          action_start = action_left;
          vif.flush = 1'b1;
          in_flush = 1'b1;
          abort_all();
        end
        ACT_RESET: begin
          phase = PH_ACTION;
          action_left = RESET_CYCLES;
          action_start = action_left;
          vif.aresetn = 1'b0;
          in_reset = 1'b1;
          abort_all();
          // a request during reset must not be accepted
          vif.rd_valid[0] = 1'b1;
          vif.rd_page[0+:`FI_PAGE_W] = '0;
          vif.rd_addr[0+:`FI_SC_W] = '0;
        end
        default: begin
          if (seg.mode == MODE_HOLD) begin
            phase = PH_HOLD_WAIT;
          end else begin
            next_segment();
          end
        end
      endcase
    endfunction

    function void drive_action();
      if (action_left > 0) begin
        action_left--;
        return;
      end
      if (in_flush) begin
        vif.flush = 1'b0;
        in_flush = 1'b0;
        phase = PH_SETTLE;
        settle_left = 4;
      end else begin
        vif.aresetn = 1'b1;
        in_reset = 1'b0;
        probe_cycle = cycle;
        // an access in the first cycle after reset
        begin
          ReadJob probe = new();
          probe.sym = null;
          probe.page = 0;
          probe.next_addr = 0;
          probe.returned = 0;
          probe.probe = 1'b1;
          jobs[0].push_front(probe);
        end
        next_segment();
      end
    endfunction

    // The page of the last symbol must be waiting for backoff vectors that only follow the flush.
    // Its last word is shown written by header exponents that differ from those at the claim.
    function void flush_waiting(Segment seg);
      SymbolRec s;
      logic [`FI_HDR_W-1:0] hdr;
      logic [4*6-1:0] exps;
      bit ok;
      string what;
      s = syms[seg.syms[seg.syms.size()-1]];
      for (int a = 0; a < 4; a++) exps[6*a+:6] = s.exps[a][5:0];
      ok   = (s.state == SYM_STARTED) && (s.end_cycle < 0);
      what = $sformatf("symbol %0d not claimed, already handed over or at its end", s.id);
      if (ok) begin
        hdr = vif.page_hdr[s.page*`FI_HDR_W+:`FI_HDR_W];
        ok = !hdr[`FI_HDR_VALID_LSB] && (hdr[`FI_HDR_SLOT_LSB+:`FI_SLOT_W] == s.slot[`FI_SLOT_W-1:0]) &&
            (hdr[`FI_HDR_SYM_LSB+:`FI_SYM_W] == s.sym[`FI_SYM_W-1:0]) &&
            (hdr[`FI_HDR_EXP_LSB+:24] == exps) && (s.start_exps != exps);
        what = $sformatf(
            "symbol %0d page %0d header %h, exponents %h at the start, %h expected",
            s.id,
            s.page,
            hdr,
            s.start_exps,
            exps
        );
      end
      rep.check("flush_wait_setup", ok, what);
      if (!ok) return;
      waiting = s;
      waiting_page = s.page;
      waiting_end = -1;
    endfunction

    // from the cycle flush rises, including the flush itself
    function void sample_waiting();
      bit quiet;
      string what;
      if (waiting == null) return;
      quiet = !(vif.page_written_valid && (vif.page_written_page == waiting_page)) &&
          !vif.page_hdr[waiting_page*`FI_HDR_W+`FI_HDR_VALID_LSB];
      what = $sformatf(
          "page %0d of symbol %0d handed over in cycle %0d after the flush",
          waiting_page,
          waiting.id,
          cycle
      );
      if (waiting_end >= 0) what = $sformatf("%s, its last vector in cycle %0d", what, waiting_end);
      rep.check("flush_wait_discarded", quiet, what);
      if ((waiting_end >= 0) && (cycle >= waiting_end + CLIP_FINAL_CYCLES)) waiting_covered = 1'b1;
      if (vif.page_start_valid && (vif.page_start_page == waiting_page)) waiting = null;
    endfunction

    function void drive_hold_wait();
      Segment seg;
      bit done;
      seg  = segs[seg_index];
      done = 1'b1;
      foreach (seg.syms[k]) begin
        SymbolRec s = syms[seg.syms[k]];
        if (s.state == SYM_PENDING || s.state == SYM_STARTED) done = 1'b0;
        if (s.state == SYM_WRITTEN && s.jobs_left > 0) done = 1'b0;
      end
      if (!done) return;
      for (int p = 0; p < NPAGE; p++) hold_page[p] = 1'b0;
      next_segment();
    endfunction

    function void abort_all();
      foreach (syms[i]) begin
        if (syms[i].seg <= seg_index && (syms[i].state == SYM_PENDING || syms[i].state == SYM_STARTED))
          syms[i].state = SYM_ABORTED;
        // reads still queued are given up, as the readers are flushed too
        if (syms[i].state == SYM_WRITTEN) syms[i].jobs_left = 0;
      end
      for (int r = 0; r < NREADER; r++) begin
        jobs[r].delete();
        inflight[r].delete();
      end
      clips_due.delete();
      for (int p = 0; p < NPAGE; p++) begin
        held[p] = 0;
        hold_page[p] = 1'b0;
        busy[p] = 1'b0;
        hdr_kept[p] = 1'b0;
      end
      ev_next = 1 << 20;
    endfunction

    function void drive_readers();
      for (int r = 0; r < NREADER; r++) begin
        ReadJob job;
        bit want;
        if (in_reset && r == 0) continue;
        vif.rd_valid[r] = 1'b0;
        if (jobs[r].size() == 0) continue;
        job = jobs[r][0];
        if (job.probe) begin
          want = (cycle == probe_cycle);
        end else begin
          want = (job.next_addr < job.sym.words()) &&
              ((segs[job.sym.seg].mode == MODE_ARB) || ($urandom % 100) < 85);
        end
        if (!want) continue;
        vif.rd_valid[r] = 1'b1;
        vif.rd_page[r*`FI_PAGE_W+:`FI_PAGE_W] = job.page[`FI_PAGE_W-1:0];
        vif.rd_addr[r*`FI_SC_W+:`FI_SC_W] = job.next_addr[`FI_SC_W-1:0];
      end
    endfunction

    // sample

    function void sample ();
      sample_waiting();
      if (in_reset || in_flush) begin
        if (action_left < action_start) check_quiet();
        if (in_reset) rep.check("reset_no_accept", vif.rd_ready == '0, "read accepted in reset");
        return;
      end
      sample_arbitration();
      sample_events();
      sample_headers();
      sample_readers();
      if (phase == PH_SETTLE) begin
        bit clean = 1'b1;
        for (int p = 0; p < NPAGE; p++)
        if (vif.page_hdr[p*`FI_HDR_W+`FI_HDR_VALID_LSB]) clean = 1'b0;
        rep.check("flush_clears_headers", clean, "a header valid bit survived the flush");
      end
    endfunction

    function void check_quiet();
      bit quiet;
      quiet = !vif.page_start_valid && !vif.page_written_valid && !vif.page_drop_valid &&
          (vif.rd_rvalid == '0) && (vif.rd_ready == '0);
      rep.check(in_reset ? "reset_outputs_idle" : "flush_outputs_idle", quiet,
                "event or handshake during reset or flush");
    endfunction

    function int find_symbol(int slot, int sym, sym_state_e state);
      foreach (segs[seg_index].syms[k]) begin
        SymbolRec s = syms[segs[seg_index].syms[k]];
        if (s.slot[`FI_SLOT_W-1:0] == slot && s.sym[`FI_SYM_W-1:0] == sym && s.state == state)
          return s.id;
      end
      return -1;
    endfunction

    // a valid header keeps every field until its page is claimed again
    function void sample_headers();
      for (int p = 0; p < NPAGE; p++) begin
        logic [`FI_HDR_W-1:0] hdr;
        string what;
        hdr = vif.page_hdr[p*`FI_HDR_W+:`FI_HDR_W];
        if (hdr[`FI_HDR_VALID_LSB]) begin
          what = $sformatf("page %0d header %h, at page_written_valid %h", p, hdr, hdr_seen[p]);
          if (!hdr_kept[p]) what = $sformatf("page %0d valid without page_written_valid", p);
          rep.check("header_stable", hdr_kept[p] && (hdr === hdr_seen[p]), what);
        end
        if (vif.page_start_valid && (vif.page_start_page == p)) hdr_kept[p] = 1'b0;
      end
    endfunction

    function int lowest_free();
      for (int p = 0; p < NPAGE; p++) if (free_prev[p] && !busy[p]) return p;
      return -1;
    endfunction

    function void sample_events();
      int id;
      if (verbose && (vif.page_start_valid || vif.page_drop_valid || vif.page_written_valid))
        $display(
            "cycle %0d start %0d page %0d slot %0d sym %0d drop %0d written %0d page %0d",
            cycle,
            vif.page_start_valid,
            vif.page_start_page,
            vif.page_start_slot,
            vif.page_start_sym,
            vif.page_drop_valid,
            vif.page_written_valid,
            vif.page_written_page
        );
      if (vif.page_start_valid) begin
        id = find_symbol(vif.page_start_slot, vif.page_start_sym, SYM_PENDING);
        rep.check(
            "page_events", id >= 0, $sformatf(
            "page start for unknown slot %0d symbol %0d", vif.page_start_slot, vif.page_start_sym));
        if (id >= 0) begin
          SymbolRec s = syms[id];
          int expected = lowest_free();
          rep.check("page_select_lowest_free", expected == int'(vif.page_start_page), $sformatf(
                    "symbol %0d got page %0d, expected %0d", id, vif.page_start_page, expected));
          rep.check("late_window_drop", !s.late, "late window was claimed");
          rep.check("page_epoch", vif.page_start_epoch == s.id[`FI_EPOCH_W-1:0], $sformatf(
                    "symbol %0d started with epoch %0d", id, vif.page_start_epoch));
          s.state = SYM_STARTED;
          s.page = vif.page_start_page;
          s.start_exps = vif.page_hdr[s.page*`FI_HDR_W+`FI_HDR_EXP_LSB+:24];
          busy[s.page] = 1'b1;
          s.jobs_left = (segs[s.seg].mode == MODE_ARB) ? 3 : 1;
          held[s.page] = s.jobs_left;
          hold_page[s.page] = (segs[s.seg].mode == MODE_HOLD);
        end
      end
      if (vif.page_drop_valid) begin
        id = find_symbol(vif.page_drop_slot, vif.page_drop_sym, SYM_PENDING);
        rep.check("page_events", id >= 0, "page drop for an unknown symbol");
        if (id >= 0) begin
          SymbolRec s = syms[id];
          rep.check("page_epoch", vif.page_drop_epoch == s.id[`FI_EPOCH_W-1:0], $sformatf(
                    "symbol %0d dropped with epoch %0d", id, vif.page_drop_epoch));
          if (s.late) begin
            rep.check("late_window_drop", 1'b1);
          end else begin
            rep.check("page_drop_no_free", lowest_free() < 0, $sformatf(
                      "symbol %0d dropped with a free page", id));
          end
          s.state = SYM_DROPPED;
        end
      end
      if (vif.page_written_valid) begin
        int page = vif.page_written_page;
        id = -1;
        foreach (syms[i]) if (syms[i].state == SYM_STARTED && syms[i].page == page) id = i;
        rep.check("page_events", id >= 0, $sformatf("page %0d written without a start", page));
        if (id >= 0) written(syms[id]);
        else
          rep.check("flush_discards", 1'b0, $sformatf(
                    "page %0d written after it was discarded", page));
      end
    endfunction

    function void written(SymbolRec s);
      logic [`FI_HDR_W-1:0] hdr;
      bit ok;
      longint latency;
      int clip_expected;
      string what;
      s.state = SYM_WRITTEN;
      busy[s.page] = 1'b0;
      hdr = vif.page_hdr[s.page*`FI_HDR_W+:`FI_HDR_W];
      hdr_seen[s.page] = hdr;
      hdr_kept[s.page] = 1'b1;
      ok = hdr[`FI_HDR_VALID_LSB] && (hdr[`FI_HDR_SLOT_LSB+:`FI_SLOT_W] == s.slot[`FI_SLOT_W-1:0]) &&
          (hdr[`FI_HDR_SYM_LSB+:`FI_SYM_W] == s.sym[`FI_SYM_W-1:0]) && (hdr[`FI_HDR_SCS_LSB] == s.scs[0]) &&
          (hdr[`FI_HDR_LOG2_LSB+:`FI_FFT_LOG2_W] == s.log2[`FI_FFT_LOG2_W-1:0]) &&
          (hdr[`FI_HDR_TREF_LSB+:`FI_HDR_TREF_W] == s.ramp[19:10]);
      rep.check("header_fields", ok, $sformatf("symbol %0d header %h", s.id, hdr));
      ok = 1'b1;
      for (int a = 0; a < 4; a++) if (hdr[`FI_HDR_EXP_LSB+6*a+:6] != s.exps[a][5:0]) ok = 1'b0;
      rep.check("block_exponent", ok, $sformatf(
                "symbol %0d exponents %h", s.id, hdr[`FI_HDR_EXP_LSB+:24]));
      clip_expected = s.clip_all();
      rep.check(s.nclip > 0 ? "clip_flags" : "header_fields",
                hdr[`FI_HDR_CLIP_LSB+:4] == clip_expected[3:0], $sformatf(
                "symbol %0d clip %b expected %b", s.id, hdr[`FI_HDR_CLIP_LSB+:4], clip_expected[3:0]
                ));
      // the page waits for the clip flags of its last vector
      what = $sformatf("symbol %0d written in cycle %0d, its last vector in cycle %0d", s.id, cycle,
                       s.end_cycle);
      if (s.end_cycle < 0) what = $sformatf("symbol %0d written before its last vector", s.id);
      rep.check("page_after_symbol_end",
                (s.end_cycle >= 0) && (cycle >= s.end_cycle + CLIP_FINAL_CYCLES), what);
      if ((s.end_cycle >= 0) &&
          (s.end_cycle + CLIP_FINAL_CYCLES > s.last_sample_cycle + s.nfft() + LATENCY_MARGIN + 2)) begin
        rep.check("page_at_symbol_end", cycle == s.end_cycle + CLIP_FINAL_CYCLES, what);
      end
      latency = cycle - s.last_sample_cycle;
      $display("latency symbol %0d size %0d: %0d cycles", s.id, s.nfft(), latency);
      if (s.log2 == 12) begin
        rep.check("latency_4096", cycle <= due(s, s.nfft() + LATENCY_MARGIN), $sformatf(
                  "symbol %0d took %0d cycles", s.id, latency));
      end
      // after a change of size the first windows wait for the drain of the
      // last transform of the old size
      if (size_changed(s)) begin
        rep.check("latency_size_change", cycle <= due(s, 4096 + 100 + s.nfft() + LATENCY_MARGIN),
                  $sformatf("symbol %0d took %0d cycles", s.id, latency));
      end else begin
        rep.check("latency_all_sizes", cycle <= due(s, s.nfft() + LATENCY_MARGIN), $sformatf(
                  "symbol %0d took %0d cycles", s.id, latency));
      end
      $fdisplay(dump_fd, "H %0d %h", s.id, hdr[`FI_HDR_EXP_LSB+:24]);
      launch_reads(s);
    endfunction

    // latest cycle of page_written_valid: the transform bound from the last window vector, or
    // the end of the symbol when that comes later
    function longint due(SymbolRec s, int transform);
      longint by_words;
      longint by_clips;
      by_words = s.last_sample_cycle + transform;
      by_clips = s.end_cycle + CLIP_FINAL_CYCLES;
      return (by_clips > by_words) ? by_clips : by_words;
    endfunction

    function bit size_changed(SymbolRec s);
      int first;
      first = segs[s.seg].syms[0];
      return (first > 0) && (syms[first-1].log2 != s.log2);
    endfunction

    function void add_job(int reader, SymbolRec s);
      ReadJob job = new();
      job.sym = s;
      job.page = s.page;
      job.next_addr = 0;
      job.returned = 0;
      job.probe = 1'b0;
      jobs[reader].push_back(job);
    endfunction

    function void launch_reads(SymbolRec s);
      if (segs[s.seg].mode == MODE_ARB) begin
        add_job(`FI_RD_LS, s);
        add_job(`FI_RD_EQ, s);
        if (arb_prev_sym >= 0) add_job(`FI_RD_SSB, syms[arb_prev_sym]);
        arb_prev_sym = s.id;
        if (s.id == segs[s.seg].syms[segs[s.seg].syms.size()-1]) add_job(`FI_RD_SSB, s);
      end else begin
        add_job($urandom % NREADER, s);
      end
    endfunction

    function void sample_arbitration();
      int page[NREADER];
      bit req [NREADER];
      for (int r = 0; r < NREADER; r++) begin
        page[r] = vif.rd_page[r*`FI_PAGE_W+:`FI_PAGE_W];
        req[r]  = vif.rd_valid[r] && page[r] < NPAGE && !busy[page[r]];
      end
      for (int r = 0; r < NREADER; r++) begin
        int rivals = 0;
        for (int q = 0; q < NREADER; q++) if (q != r && req[q] && page[q] == page[r]) rivals++;
        if (req[r] && rivals == 0) begin
          rep.check("arbitration_other_page", vif.rd_ready[r], $sformatf(
                    "reader %0d waited alone", r));
        end
      end
      // contests: the first reader after the last winner goes
      for (int r = 0; r < NREADER; r++) begin
        logic [NREADER-1:0] rivals;
        int expected;
        rivals = '0;
        for (int q = 0; q < NREADER; q++) if (req[q] && page[q] == page[r]) rivals[q] = 1'b1;
        // each contest is checked once, from its lowest reader
        if (!req[r] || $countones(rivals) < 2 || rivals[r] == 1'b0) continue;
        if (r > 0 && (rivals & ((1 << r) - 1)) != '0) continue;
        expected = -1;
        for (int k = 1; k <= NREADER && expected < 0; k++) begin
          int candidate = (last_winner + k) % NREADER;
          if (rivals[candidate]) expected = candidate;
        end
        rep.check("arbitration_round_robin", (vif.rd_ready & rivals) == (1 << expected), $sformatf(
                  "page %0d ready %b expected reader %0d", page[r], vif.rd_ready, expected));
        last_winner = expected;
      end
    endfunction

    function void sample_readers();
      for (int r = 0; r < NREADER; r++) begin
        if (vif.rd_rvalid[r]) begin
          ReadJob job;
          int addr;
          bit known;
          known = (inflight[r].size() > 0) && (jobs[r].size() > 0);
          rep.check("read_returns", known, $sformatf("reader %0d got an unrequested word", r));
          if (known) begin
            job  = jobs[r][0];
            addr = inflight[r].pop_front();
            if (!job.probe) begin
              logic [127:0] expected;
              expected = words[job.sym.word_offset+addr];
              rep.check($sformatf("page_words_%0d", job.sym.nfft()),
                        vif.rd_rdata[r*128+:128] === expected, $sformatf(
                        "symbol %0d address %0d reader %0d got %h expected %h",
                        job.sym.id,
                        addr,
                        r,
                        vif.rd_rdata[r*128+:128],
                        expected
                        ));
              if (r == `FI_RD_LS || segs[job.sym.seg].mode != MODE_ARB)
                $fdisplay(dump_fd, "W %0d %0d %h", job.sym.id, addr, vif.rd_rdata[r*128+:128]);
            end
            job.returned++;
          end
        end
        if (vif.rd_valid[r] && vif.rd_ready[r] && jobs[r].size() > 0) begin
          ReadJob job = jobs[r][0];
          if (job.probe)
            rep.check("reset_first_cycle_access", cycle == probe_cycle, "probe accepted late");
          inflight[r].push_back(job.next_addr);
          job.next_addr++;
        end else if (jobs[r].size() > 0 && jobs[r][0].probe && cycle == probe_cycle) begin
          rep.check("reset_first_cycle_access", 1'b0,
                    "probe not accepted in the first cycle after reset");
          jobs[r].pop_front();
        end
        if (jobs[r].size() > 0) begin
          ReadJob job = jobs[r][0];
          int total = job.probe ? 1 : job.sym.words();
          if (job.returned == total) begin
            if (job.probe) begin
              rep.check("reset_first_cycle_access", 1'b1);
            end else begin
              job.sym.jobs_left--;
              if (held[job.page] > 0) held[job.page]--;
            end
            jobs[r].pop_front();
          end
        end
      end
    endfunction

    // end of test

    task finish();
      int n_written;
      int n_dropped;
      int n_aborted;
      // let pages in flight finish
      for (int wait_cycles = 0; wait_cycles < DRAIN_CYCLES; wait_cycles++) begin
        bit busy_any = 1'b0;
        foreach (syms[i]) begin
          if (syms[i].state == SYM_PENDING || syms[i].state == SYM_STARTED) busy_any = 1'b1;
          if (syms[i].state == SYM_WRITTEN && syms[i].jobs_left > 0) busy_any = 1'b1;
        end
        if (!busy_any) break;
        @(posedge vif.aclk);
        #1;
        cycle++;
        drive();
        #7;
        sample ();
      end
      n_written = 0;
      n_dropped = 0;
      n_aborted = 0;
      foreach (syms[i]) begin
        case (syms[i].state)
          SYM_WRITTEN: n_written++;
          SYM_DROPPED: n_dropped++;
          SYM_ABORTED: n_aborted++;
          default: rep.check("events_complete", 1'b0, $sformatf("symbol %0d never finished", i));
        endcase
        if (syms[i].state == SYM_WRITTEN)
          rep.check("events_complete", syms[i].jobs_left == 0, $sformatf("symbol %0d not read", i));
      end
      $display("symbols written %0d, dropped %0d, aborted %0d in %0d cycles", n_written, n_dropped,
               n_aborted, cycle);
      rep.expect_seen("page_words_256", 1000);
      rep.expect_seen("page_words_512", 100);
      rep.expect_seen("page_words_1024", 100);
      rep.expect_seen("page_words_2048", 100);
      rep.expect_seen("page_words_4096", 1000);
      rep.expect_seen("page_drop_no_free", 2);
      rep.expect_seen("late_window_drop", 2);
      rep.expect_seen("arbitration_round_robin", 500);
      rep.expect_seen("arbitration_other_page", 1000);
      rep.expect_seen("clip_flags", 9);
      rep.expect_seen("page_after_symbol_end", 40);
      rep.expect_seen("page_at_symbol_end", 3);
      rep.expect_seen("header_stable", 10000);
      rep.expect_seen("latency_4096", 3);
      rep.expect_seen("latency_size_change", 10);
      rep.expect_seen("flush_clears_headers", 1);
      rep.expect_seen("reset_outputs_idle", 3);
      rep.expect_seen("reset_first_cycle_access", 2);
      rep.expect_seen("events_complete", 40);
      rep.expect_seen("place_in_cp", 1);
      rep.expect_seen("flush_wait_setup", 1);
      rep.expect_seen("flush_wait_discarded", 100);
      rep.check("flush_wait_covered", waiting_covered,
                "the waiting page was claimed again before its last vector and three cycles");
      $fclose(dump_fd);
      rep.summary();
    endtask

  endclass

endpackage
