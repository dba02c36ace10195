`include "fi_defs.vh"

interface eq_if (
    input logic aclk
);
  logic                            aresetn;
  logic                            flush;
  logic                            idle;
  logic                            wi_valid;
  logic                            wi_ready;
  logic [          `FI_EQWI_W-1:0] wi;
  logic                            done_valid;
  logic [           `FI_TAG_W-1:0] done_tag;
  logic                            rd_valid;
  logic                            rd_ready;
  logic [          `FI_PAGE_W-1:0] rd_page;
  logic [            `FI_SC_W-1:0] rd_addr;
  logic                            rd_rvalid;
  logic [     `FI_PAGE_WORD_W-1:0] rd_rdata;
  logic [ `FI_NPAGE*`FI_HDR_W-1:0] page_hdr;
  logic                            ti_set_valid;
  logic                            ti_set_ready;
  logic [         `FI_TISET_W-1:0] ti_set;
  logic                            ti_rd_valid;
  logic                            ti_rd_ready;
  logic [            `FI_SC_W-1:0] ti_rd_sc;
  logic                            ti_rsp_valid;
  logic [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h;
  logic [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp;
  logic [       `FI_COV_REC_W-1:0] ti_rsp_cov;
  logic                            ti_rsp_bstart;
  logic                            m_eq_tvalid;
  logic                            m_eq_tready;
  logic [      `FI_EQ_TDATA_W-1:0] m_eq_tdata;
  logic [      `FI_EQ_TUSER_W-1:0] m_eq_tuser;
  logic                            m_eq_tlast;
  logic                            rep_valid;
  logic                            rep_ready;
  logic [           `FI_REP_W-1:0] rep_data;
endinterface

// deterministic random numbers for the stand-ins
class eq_random;
  int unsigned state;

  function new(int unsigned seed);
    state = (seed == 0) ? 32'h1234_5678 : seed;
  endfunction

  function int unsigned next();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  // true with the given percentage
  function bit chance(int percent);
    return (next() % 100) < percent;
  endfunction
endclass

typedef struct {
  logic [`FI_EQ_TDATA_W-1:0] tdata;
  logic [`FI_EQ_TUSER_W-1:0] tuser;
  logic                      tlast;
} eq_beat_t;

typedef struct {
  logic                            bstart;
  logic [`FI_NLAYER*`FI_EXP_W-1:0] exp;
  logic [`FI_NLINK*`FI_CPLX_W-1:0] h;
  logic [`FI_COV_REC_W-1:0]        cov;
} eq_row_t;

// one phase of a case: work items, rows and what must come out
class eq_phase;
  logic     [ `FI_EQWI_W-1:0] items         [$];
  logic     [`FI_TISET_W-1:0] tisets        [$];
  eq_row_t                    rows[longint];
  eq_beat_t                   beats         [$];
  logic     [  `FI_TAG_W-1:0] dones         [$];
  logic     [          159:0] records       [$];

  function automatic bit load(string dir, string phase);
    int fd;
    string path;
    logic [`FI_EQWI_W-1:0] w;
    logic [`FI_TISET_W-1:0] t;
    int ordinal;
    int sc;
    int bstart;
    eq_row_t row;
    eq_beat_t beat;
    logic [3:0] tag;
    logic [159:0] rec;

    path = {dir, "/", phase, "_items.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 0;
    end
    while ($fscanf(
        fd, "%h %h %d", w, t, ordinal
    ) == 3) begin
      items.push_back(w);
      if (ordinal == 0) begin
        tisets.push_back(t);
      end
    end
    $fclose(fd);

    path = {dir, "/", phase, "_rows.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 0;
    end
    while ($fscanf(
        fd, "%h %h %d %h %h %h", ordinal, sc, bstart, row.exp, row.h, row.cov
    ) == 6) begin
      row.bstart = bstart[0];
      rows[(longint'(ordinal)<<12)|sc] = row;
    end
    $fclose(fd);

    path = {dir, "/", phase, "_exp.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 0;
    end
    while ($fscanf(
        fd, "%h %h %d", beat.tdata, beat.tuser, bstart
    ) == 3) begin
      beat.tlast = bstart[0];
      beats.push_back(beat);
    end
    $fclose(fd);

    path = {dir, "/", phase, "_done.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 0;
    end
    while ($fscanf(
        fd, "%h", tag
    ) == 1) begin
      dones.push_back(tag);
    end
    $fclose(fd);

    path = {dir, "/", phase, "_rep.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 0;
    end
    while ($fscanf(
        fd, "%h", rec
    ) == 1) begin
      records.push_back(rec);
    end
    $fclose(fd);
    return 1;
  endfunction
endclass

// page read port of the page ring: in-order responses after a random latency
class eq_page_port;
  virtual eq_if vif;
  eq_random rnd;
  int ready_percent;
  logic [`FI_PAGE_WORD_W-1:0] mem[longint];
  longint pending_addr[$];
  longint pending_time[$];
  longint now;
  bit respond;
  logic [`FI_PAGE_WORD_W-1:0] respond_data;
  int errors;

  function new(virtual eq_if vif, eq_random rnd, int ready_percent);
    this.vif = vif;
    this.rnd = rnd;
    this.ready_percent = ready_percent;
  endfunction

  function void reset();
    pending_addr.delete();
    pending_time.delete();
  endfunction

  function void sample (longint cycle);
    longint last_time;
    now = cycle;
    if (vif.aresetn && vif.rd_valid && vif.rd_ready) begin
      last_time = (pending_time.size() > 0) ? pending_time[$] : 0;
      pending_addr.push_back(longint'(vif.rd_page) * 4096 + vif.rd_addr);
      pending_time.push_back(
          (cycle + 1 + (rnd.next() % 4) > last_time + 1) ?
                             cycle + 1 + (rnd.next() % 4) : last_time + 1);
    end
  endfunction

  function void drive();
    vif.rd_ready  = rnd.chance(ready_percent);
    vif.rd_rvalid = 0;
    if (pending_time.size() > 0 && pending_time[0] <= now + 1) begin
      vif.rd_rvalid = 1;
      if (mem.exists(pending_addr[0])) begin
        vif.rd_rdata = mem[pending_addr[0]];
      end else begin
        vif.rd_rdata = 'x;
        errors++;
        $display("ERROR page read of unwritten address %0h", pending_addr[0]);
      end
      void'(pending_addr.pop_front());
      void'(pending_time.pop_front());
    end
  endfunction
endclass

// fi_tinterp stand-in: one ti_set per data symbol, rows after a fixed latency
class eq_ti_port;
  virtual eq_if vif;
  eq_random rnd;
  int ready_percent;
  int set_percent;
  int latency;
  eq_phase phase;
  int ordinal;
  longint pending_key[$];
  longint pending_time[$];
  longint now;
  longint first_row;
  int errors;

  function new(virtual eq_if vif, eq_random rnd, int ready_percent, int set_percent, int latency);
    this.vif = vif;
    this.rnd = rnd;
    this.ready_percent = ready_percent;
    this.set_percent = set_percent;
    this.latency = latency;
    ordinal = -1;
    first_row = -1;
  endfunction

  function void start(eq_phase phase);
    this.phase = phase;
    ordinal = -1;
  endfunction

  function void reset();
    pending_key.delete();
    pending_time.delete();
  endfunction

  function void sample (longint cycle);
    now = cycle;
    if (!vif.aresetn) begin
      return;
    end
    if (vif.ti_set_valid && vif.ti_set_ready) begin
      ordinal++;
      if (phase == null || ordinal >= phase.tisets.size()) begin
        errors++;
        $display("ERROR unexpected ti_set %h", vif.ti_set);
      end else if (vif.ti_set !== phase.tisets[ordinal]) begin
        errors++;
        $display("ERROR ti_set %0d is %h, expected %h", ordinal, vif.ti_set, phase.tisets[ordinal]);
      end
    end
    if (vif.ti_rd_valid && vif.ti_rd_ready) begin
      pending_key.push_back((longint'(ordinal) << 12) | vif.ti_rd_sc);
      pending_time.push_back(cycle + latency);
    end
  endfunction

  function void drive();
    eq_row_t row;
    vif.ti_set_ready = rnd.chance(set_percent);
    vif.ti_rd_ready  = rnd.chance(ready_percent);
    vif.ti_rsp_valid = 0;
    if (pending_time.size() > 0 && pending_time[0] <= now + 1) begin
      vif.ti_rsp_valid = 1;
      if (first_row < 0) begin
        first_row = now + 1;
      end
      if (phase != null && phase.rows.exists(pending_key[0])) begin
        row               = phase.rows[pending_key[0]];
        vif.ti_rsp_h      = row.h;
        vif.ti_rsp_exp    = row.exp;
        vif.ti_rsp_cov    = row.cov;
        vif.ti_rsp_bstart = row.bstart;
      end else begin
        errors++;
        $display("ERROR row %0h was not expected", pending_key[0]);
      end
      void'(pending_key.pop_front());
      void'(pending_time.pop_front());
    end
  endfunction
endclass

// work item source
class eq_wi_driver;
  virtual eq_if vif;
  eq_random rnd;
  logic [`FI_EQWI_W-1:0] queue[$];
  bit offering;

  function new(virtual eq_if vif, eq_random rnd);
    this.vif = vif;
    this.rnd = rnd;
  endfunction

  function void load(eq_phase phase);
    queue = phase.items;
  endfunction

  function void sample ();
    if (vif.aresetn && vif.wi_valid && vif.wi_ready) begin
      void'(queue.pop_front());
      offering = 0;
    end
  endfunction

  function void drive();
    if (!offering && queue.size() > 0 && rnd.chance(70)) begin
      offering = 1;
    end
    vif.wi_valid = offering;
    vif.wi       = (queue.size() > 0) ? queue[0] : '0;
  endfunction

  function void clear();
    queue.delete();
    offering = 0;
  endfunction
endclass

// m_eq, done and report monitor
class eq_monitor;
  virtual eq_if vif;
  eq_random rnd;
  int ready_percent;
  int rep_percent;
  eq_beat_t beats[$];
  logic [`FI_TAG_W-1:0] dones[$];
  logic [159:0] records[$];
  bit item_last[$];
  int taken[16];
  int ended[16];
  longint first_beat;
  longint last_beat;
  int errors;
  logic [`FI_EQ_TDATA_W-1:0] held_data;
  logic [`FI_EQ_TUSER_W-1:0] held_user;
  logic held_last;
  bit held;

  function new(virtual eq_if vif, eq_random rnd, int ready_percent, int rep_percent);
    this.vif = vif;
    this.rnd = rnd;
    this.ready_percent = ready_percent;
    this.rep_percent = rep_percent;
    first_beat = -1;
  endfunction

  function void sample (longint cycle);
    eq_beat_t beat;
    if (!vif.aresetn) begin
      held = 0;
      return;
    end
    // AXI4-Stream: an offered beat stays unchanged until it is taken
    if (held && (!vif.m_eq_tvalid || vif.m_eq_tdata !== held_data || vif.m_eq_tuser !== held_user ||
                 vif.m_eq_tlast !== held_last)) begin
      errors++;
      $display("ERROR m_eq beat changed while held off");
    end
    held = vif.m_eq_tvalid && !vif.m_eq_tready;
    held_data = vif.m_eq_tdata;
    held_user = vif.m_eq_tuser;
    held_last = vif.m_eq_tlast;
    if (vif.m_eq_tvalid && vif.m_eq_tready) begin
      beat.tdata = vif.m_eq_tdata;
      beat.tuser = vif.m_eq_tuser;
      beat.tlast = vif.m_eq_tlast;
      beats.push_back(beat);
      if (first_beat < 0) begin
        first_beat = cycle;
      end
      last_beat = cycle;
    end
    // the done of a job's last work item comes only after the job's record was taken
    if (vif.done_valid) begin
      if (dones.size() < item_last.size() && item_last[dones.size()]) begin
        ended[vif.done_tag]++;
        if (taken[vif.done_tag] < ended[vif.done_tag]) begin
          errors++;
          $display("ERROR done of the last work item of tag %0d before its record in cycle %0d",
                   vif.done_tag, cycle);
        end
      end
      dones.push_back(vif.done_tag);
    end
    if (vif.rep_valid && vif.rep_ready) begin
      records.push_back(vif.rep_data[159:0]);
      taken[vif.rep_data[15:12]]++;
    end
  endfunction

  function void expect_items(eq_phase ph);
    item_last.delete();
    foreach (ph.items[i]) begin
      item_last.push_back(ph.items[i][`FI_EQWI_LAST_LSB]);
    end
  endfunction

  function void drive();
    vif.m_eq_tready = rnd.chance(ready_percent);
    vif.rep_ready   = rnd.chance(rep_percent);
  endfunction

  function void clear();
    beats.delete();
    dones.delete();
    records.delete();
    taken = '{default: 0};
    ended = '{default: 0};
    first_beat = -1;
  endfunction
endclass

// one test case
class eq_test;
  virtual eq_if vif;
  string dir;
  string name;
  eq_random rnd;
  eq_phase pre;
  eq_phase post;
  eq_page_port pages;
  eq_ti_port ti;
  eq_wi_driver wis;
  eq_monitor mon;
  int flush_at;
  int reset_at;
  int thru;
  int churn;
  eq_random churn_rnd;
  bit owned[`FI_NPAGE];
  longint cycle;
  int flush_cycles;
  bit in_post;
  bit flushing;
  bit resetting;
  int reset_count;
  eq_beat_t pre_got[$];
  logic [`FI_TAG_W-1:0] pre_done[$];
  logic [159:0] pre_rep[$];
  int errors;

  function new(virtual eq_if vif, string dir);
    int bp;
    int rdbp;
    int tibp;
    int tilat;
    int setbp;
    int repbp;
    int seed;
    this.vif = vif;
    this.dir = dir;
    if (!$value$plusargs("bp=%d", bp)) bp = 100;
    if (!$value$plusargs("rdbp=%d", rdbp)) rdbp = 100;
    if (!$value$plusargs("tibp=%d", tibp)) tibp = 100;
    if (!$value$plusargs("tilat=%d", tilat)) tilat = 6;
    if (!$value$plusargs("setbp=%d", setbp)) setbp = 100;
    if (!$value$plusargs("repbp=%d", repbp)) repbp = 100;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("thru=%d", thru)) thru = 0;
    if (!$value$plusargs("churn=%d", churn)) churn = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd   = new(seed);
    churn_rnd = new(seed + 7);
    pre   = new();
    post  = new();
    pages = new(vif, rnd, rdbp);
    ti    = new(vif, rnd, tibp, setbp, tilat);
    wis   = new(vif, rnd);
    mon   = new(vif, rnd, bp, repbp);
  endfunction

  function automatic bit load();
    int fd;
    longint addr;
    logic [`FI_PAGE_WORD_W-1:0] word;
    logic [`FI_HDR_W-1:0] hdr;
    string path;
    if (!pre.load(dir, "pre") || !post.load(dir, "post")) begin
      return 0;
    end
    path = {dir, "/pages.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 0;
    end
    while ($fscanf(
        fd, "%h %h", addr, word
    ) == 2) begin
      pages.mem[addr] = word;
    end
    $fclose(fd);
    path = {dir, "/hdr.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 0;
    end
    for (int p = 0; p < `FI_NPAGE; p++) begin
      if ($fscanf(fd, "%h", hdr) != 1) begin
        $display("FAIL short header file");
        return 0;
      end
      vif.page_hdr[p*`FI_HDR_W+:`FI_HDR_W] = hdr;
    end
    $fclose(fd);
    foreach (pre.items[i]) mark_owned(pre.items[i]);
    foreach (post.items[i]) mark_owned(post.items[i]);
    ti.start(pre);
    wis.load(pre);
    mon.expect_items(pre);
    return 1;
  endfunction

  // pages named by items with PVALID set are owned and keep their header
  function void mark_owned(logic [`FI_EQWI_W-1:0] item);
    if (item[`FI_EQWI_PVALID_LSB]) begin
      owned[item[`FI_EQWI_PAGE_LSB+:`FI_PAGE_W]] = 1;
    end
  endfunction

  // The ring writer claims and writes pages that no item owns at any time, so their headers
  // change under items that name them without PVALID.
  function void churn_headers();
    logic [95:0] word;
    for (int p = 0; p < `FI_NPAGE; p++) begin
      if (!owned[p] && churn_rnd.chance(churn)) begin
        word = {churn_rnd.next(), churn_rnd.next(), churn_rnd.next()};
        vif.page_hdr[p*`FI_HDR_W+:`FI_HDR_W] = word[`FI_HDR_W-1:0];
      end
    end
  endfunction

  function void sample ();
    cycle++;
    pages.sample(cycle);
    ti.sample(cycle);
    wis.sample();
    mon.sample(cycle);
  endfunction

  // switch to the work after a flush or a reset
  function void begin_post();
    pre_got  = mon.beats;
    pre_done = mon.dones;
    pre_rep  = mon.records;
    mon.clear();
    mon.expect_items(post);
    ti.start(post);
    wis.load(post);
    // the first work item is offered in the first cycle after the reset or flush ends
    wis.offering = 1;
    in_post = 1;
  endfunction

  function void drive();
    if (reset_at > 0 && cycle == reset_at) begin
      resetting   = 1;
      reset_count = 0;
      wis.clear();
    end
    if (resetting) begin
      vif.aresetn = 0;
      pages.reset();
      ti.reset();
      reset_count++;
      if (reset_count == 6) begin
        resetting = 0;
        begin_post();
      end
    end else begin
      vif.aresetn = 1;
    end

    if (flush_at > 0 && cycle == flush_at) begin
      flushing = 1;
      flush_cycles = 0;
      wis.clear();
    end
    if (flushing) begin
      flush_cycles++;
      if (flush_cycles > 4 && vif.idle) begin
        flushing = 0;
        begin_post();
      end
    end
    vif.flush = flushing;

    if (churn > 0) begin
      churn_headers();
    end
    pages.drive();
    ti.drive();
    wis.drive();
    mon.drive();
  endfunction

  function bit finished();
    eq_phase ph;
    ph = (flush_at > 0 || reset_at > 0) ? post : pre;
    if ((flush_at > 0 || reset_at > 0) && !in_post) begin
      return 0;
    end
    return mon.beats.size() >= ph.beats.size() && mon.dones.size() >= ph.dones.size() &&
        mon.records.size() >= ph.records.size() && wis.queue.size() == 0 && vif.idle;
  endfunction

  function void compare_stream(string what, eq_beat_t got[$], eq_beat_t want[$], bit prefix);
    int n;
    n = got.size();
    if (!prefix && got.size() != want.size()) begin
      errors++;
      $display("ERROR %s: %0d beats, expected %0d", what, got.size(), want.size());
    end
    if (got.size() > want.size()) begin
      n = want.size();
    end
    for (int i = 0; i < n; i++) begin
      if (got[i].tdata !== want[i].tdata || got[i].tuser !== want[i].tuser || got[i].tlast !== want[i].tlast) begin
        errors++;
        if (errors < 12) begin
          $display("ERROR %s beat %0d: got %h %h %b, expected %h %h %b", what, i, got[i].tdata,
                   got[i].tuser, got[i].tlast, want[i].tdata, want[i].tuser, want[i].tlast);
        end
      end
    end
  endfunction

  function void check();
    eq_beat_t body[$];
    bit open[16];
    int tag;
    int aborts;

    if (flush_at > 0 || reset_at > 0) begin
      // before the event: a prefix of the expected stream, then one closing beat per open packet
      foreach (pre_got[i]) begin
        if (pre_got[i].tuser[`FI_EQU_ABORT_LSB]) begin
          aborts++;
          tag = pre_got[i].tuser[`FI_EQU_TAG_LSB+:4];
          if (!open[tag] || pre_got[i].tdata !== 0 || !pre_got[i].tlast) begin
            errors++;
            $display("ERROR abort beat for tag %0d is wrong or not needed", tag);
          end
          open[tag] = 0;
        end else begin
          if (aborts > 0) begin
            errors++;
            $display("ERROR data beat after an abort beat");
          end
          body.push_back(pre_got[i]);
          tag = pre_got[i].tuser[`FI_EQU_TAG_LSB+:4];
          open[tag] = !pre_got[i].tlast;
        end
      end
      compare_stream("before", body, pre.beats, 1);
      if (flush_at > 0) begin
        foreach (open[t]) begin
          if (open[t]) begin
            errors++;
            $display("ERROR packet of tag %0d left open by the flush", t);
          end
        end
        if (body.size() == 0 || body.size() >= pre.beats.size()) begin
          errors++;
          $display("ERROR the flush did not cut the stream (%0d of %0d beats)", body.size(),
                   pre.beats.size());
        end
      end else if (aborts > 0) begin
        errors++;
        $display("ERROR abort beats after a reset");
      end
      compare_stream("after", mon.beats, post.beats, 0);
      if (mon.dones != post.dones) begin
        errors++;
        $display("ERROR done tags after the event differ");
      end
      if (mon.records != post.records) begin
        errors++;
        $display("ERROR records after the event differ");
      end
    end else begin
      compare_stream("stream", mon.beats, pre.beats, 0);
      if (mon.dones != pre.dones) begin
        errors++;
        $display("ERROR done tags: got %p, expected %p", mon.dones, pre.dones);
      end
      if (mon.records.size() != pre.records.size()) begin
        errors++;
        $display("ERROR %0d records, expected %0d", mon.records.size(), pre.records.size());
      end else begin
        foreach (pre.records[i]) begin
          if (mon.records[i] !== pre.records[i]) begin
            errors++;
            $display("ERROR record %0d: got %h, expected %h", i, mon.records[i], pre.records[i]);
          end
        end
      end
    end
    if (!(flush_at > 0 || reset_at > 0)) begin
      $display("LATENCY first channel row in cycle %0d, first beat in cycle %0d", ti.first_row,
               mon.first_beat);
    end
    if (thru) begin
      real rate;
      rate = real'(mon.beats.size()) / real'(mon.last_beat - mon.first_beat + 1);
      $display("THROUGHPUT %0d beats in %0d cycles, %f beats a cycle", mon.beats.size(),
               mon.last_beat - mon.first_beat + 1, rate);
      // thru gives the required rate in percent, 1 for one beat a cycle
      if (rate < ((thru == 1) ? 0.99 : real'(thru) / 100.0)) begin
        errors++;
        $display("ERROR throughput below the required rate");
      end
    end
    errors += pages.errors + ti.errors + mon.errors;
  endfunction

  function void dump();
    int fd;
    fd = $fopen({dir, "/got.txt"}, "w");
    foreach (mon.beats[i]) begin
      $fdisplay(fd, "%h %h %0d", mon.beats[i].tdata, mon.beats[i].tuser, mon.beats[i].tlast);
    end
    $fclose(fd);
  endfunction
endclass

module tb_eq;
  logic aclk = 1'b0;
  always #1 aclk = ~aclk;

  eq_if vif (aclk);

  fi_eq dut (
      .aclk         (aclk),
      .aresetn      (vif.aresetn),
      .flush        (vif.flush),
      .idle         (vif.idle),
      .wi_valid     (vif.wi_valid),
      .wi_ready     (vif.wi_ready),
      .wi           (vif.wi),
      .done_valid   (vif.done_valid),
      .done_tag     (vif.done_tag),
      .rd_valid     (vif.rd_valid),
      .rd_ready     (vif.rd_ready),
      .rd_page      (vif.rd_page),
      .rd_addr      (vif.rd_addr),
      .rd_rvalid    (vif.rd_rvalid),
      .rd_rdata     (vif.rd_rdata),
      .page_hdr     (vif.page_hdr),
      .ti_set_valid (vif.ti_set_valid),
      .ti_set_ready (vif.ti_set_ready),
      .ti_set       (vif.ti_set),
      .ti_rd_valid  (vif.ti_rd_valid),
      .ti_rd_ready  (vif.ti_rd_ready),
      .ti_rd_sc     (vif.ti_rd_sc),
      .ti_rsp_valid (vif.ti_rsp_valid),
      .ti_rsp_h     (vif.ti_rsp_h),
      .ti_rsp_exp   (vif.ti_rsp_exp),
      .ti_rsp_cov   (vif.ti_rsp_cov),
      .ti_rsp_bstart(vif.ti_rsp_bstart),
      .m_eq_tvalid  (vif.m_eq_tvalid),
      .m_eq_tready  (vif.m_eq_tready),
      .m_eq_tdata   (vif.m_eq_tdata),
      .m_eq_tuser   (vif.m_eq_tuser),
      .m_eq_tlast   (vif.m_eq_tlast),
      .rep_valid    (vif.rep_valid),
      .rep_ready    (vif.rep_ready),
      .rep_data     (vif.rep_data)
  );

  eq_test test;
  string dir;
  longint watchdog;
  bit running;

  initial begin
    if (!$value$plusargs("case=%s", dir)) begin
      $display("FAIL no +case given");
      $finish;
    end
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 200000;
    vif.aresetn      = 1'b0;
    vif.flush        = 1'b0;
    vif.wi_valid     = 1'b0;
    vif.rd_ready     = 1'b0;
    vif.rd_rvalid    = 1'b0;
    vif.ti_set_ready = 1'b0;
    vif.ti_rd_ready  = 1'b0;
    vif.ti_rsp_valid = 1'b0;
    vif.m_eq_tready  = 1'b0;
    vif.rep_ready    = 1'b0;
    vif.page_hdr     = '0;
    test             = new(vif, dir);
    if (!test.load()) begin
      $display("FAIL %s: case files", dir);
      $finish;
    end
    repeat (4) @(negedge aclk);
    vif.aresetn = 1'b1;
    running = 1;
  end

  always @(posedge aclk) begin
    if (running) begin
      test.sample();
      if (test.finished()) begin
        running = 0;
        test.check();
        test.dump();
        if (test.errors == 0) begin
          $display("PASS %s (%0d cycles)", dir, test.cycle);
        end else begin
          $display("FAIL %s: %0d errors", dir, test.errors);
        end
        $finish;
      end else if (test.cycle >= watchdog) begin
        running = 0;
        test.check();
        test.dump();
        $display("FAIL %s: watchdog after %0d cycles, %0d beats", dir, test.cycle,
                 test.mon.beats.size());
        $finish;
      end
    end
  end

  always @(negedge aclk) begin
    if (running) begin
      test.drive();
    end
  end
endmodule
