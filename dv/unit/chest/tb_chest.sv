`timescale 1ns / 1ps

`include "fi_defs.vh"
`include "fi_chest_defs.vh"

// expected results of one work item
class ls_item;
  logic [`FI_LSWI_W-1:0] wi;
  int unsigned row_sc[$];
  logic [23:0] row_exp[$];
  logic [511:0] row_h[$];
  int unsigned cov_bundle[$];
  logic [`FI_COV_REC_W-1:0] cov_rec[$];
  logic [191:0] record;
  bit has_cfo;
  logic [15:0] cfo;
  bit has_fpt;
  logic [15:0] fpt;
  int unsigned tag;
  int unsigned entry;
  bit done_seen;
  bit rep_seen;
  int cfo_seen;
  int fpt_seen;

  function automatic ls_item copy();
    ls_item item = new();
    item.wi = wi;
    item.row_sc = row_sc;
    item.row_exp = row_exp;
    item.row_h = row_h;
    item.cov_bundle = cov_bundle;
    item.cov_rec = cov_rec;
    item.record = record;
    item.has_cfo = has_cfo;
    item.cfo = cfo;
    item.has_fpt = has_fpt;
    item.fpt = fpt;
    item.tag = tag;
    item.entry = entry;
    return item;
  endfunction
endclass

// one time-interpolation read setup and its reads
class ti_item;
  logic [`FI_TISET_W-1:0] set;
  int unsigned sc[$];
  bit bstart[$];
  logic [23:0] exp[$];
  logic [511:0] h[$];
  logic [`FI_COV_REC_W-1:0] cov[$];
endclass

class chest_case;
  string name;
  int stream_bound = -1;
  int flat_limit = -1;
  int static_limit = -1;
  int unsigned page_id[$];
  int unsigned page_len[$];
  logic [127:0] page_words[$];
  int unsigned hdr_page[$];
  logic [63:0] hdr_word[$];
  int unsigned coef_addr[$];
  logic [31:0] coef_data[$];
  ls_item items[$];
  ti_item reads[$];
endclass

// parses the case file written by scripts/gen_chest_cases.py
class case_reader;
  chest_case cases[$];

  function automatic int load(string path);
    int fd;
    string line;
    string word;
    chest_case current;
    ls_item item;
    ti_item read;
    int count;
    int unsigned a;
    int unsigned b;
    logic [1023:0] x;
    logic [1023:0] y;
    logic [1023:0] z;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 2) continue;
      void'($sscanf(line, "%s", word));
      case (word)
        "case": begin
          current = new();
          void'($sscanf(line, "case %s", current.name));
          cases.push_back(current);
        end
        "stream": begin
          void'($sscanf(line, "stream %d", current.stream_bound));
        end
        "flat": begin
          void'($sscanf(line, "flat %d", current.flat_limit));
        end
        "static": begin
          void'($sscanf(line, "static %d", current.static_limit));
        end
        "page": begin
          void'($sscanf(line, "page %d %d", a, count));
          current.page_id.push_back(a);
          current.page_len.push_back(count);
          for (int i = 0; i < count; i++) begin
            void'($fgets(line, fd));
            void'($sscanf(line, "%h", x));
            current.page_words.push_back(x[127:0]);
          end
        end
        "hdr": begin
          void'($sscanf(line, "hdr %d %h", a, x));
          current.hdr_page.push_back(a);
          current.hdr_word.push_back(x[63:0]);
        end
        "coef": begin
          void'($sscanf(line, "coef %h %h", a, x));
          current.coef_addr.push_back(a);
          current.coef_data.push_back(x[31:0]);
        end
        "lswi": begin
          item = new();
          void'($sscanf(line, "lswi %h", x));
          item.wi = x[`FI_LSWI_W-1:0];
          current.items.push_back(item);
        end
        "row": begin
          void'($sscanf(line, "row %h %h %h", a, y, x));
          item.row_sc.push_back(a);
          item.row_exp.push_back(y[23:0]);
          item.row_h.push_back(x[511:0]);
        end
        "cov": begin
          void'($sscanf(line, "cov %h %h", a, x));
          item.cov_bundle.push_back(a);
          item.cov_rec.push_back(x[`FI_COV_REC_W-1:0]);
        end
        "rsrec": begin
          logic [31:0] w[6];
          void'($sscanf(line, "rsrec %h %h %h %h %h %h", w[0], w[1], w[2], w[3], w[4], w[5]));
          item.record = {w[5], w[4], w[3], w[2], w[1], w[0]};
        end
        "pilcfo": begin
          void'($sscanf(line, "pilcfo %h", x));
          item.has_cfo = 1;
          item.cfo = x[15:0];
        end
        "fpt": begin
          void'($sscanf(line, "fpt %h", x));
          item.has_fpt = 1;
          item.fpt = x[15:0];
        end
        "done": begin
          void'($sscanf(line, "done %h %h", a, b));
          item.tag   = a;
          item.entry = b;
        end
        "tiset": begin
          read = new();
          void'($sscanf(line, "tiset %h", x));
          read.set = x[`FI_TISET_W-1:0];
          current.reads.push_back(read);
        end
        "tird": begin
          void'($sscanf(line, "tird %h %d %h %h %h", a, b, y, x, z));
          read.sc.push_back(a);
          read.bstart.push_back(b != 0);
          read.exp.push_back(y[23:0]);
          read.h.push_back(x[511:0]);
          read.cov.push_back(z[`FI_COV_REC_W-1:0]);
        end
        default: ;
      endcase
    end
    $fclose(fd);
    return cases.size();
  endfunction
endclass

module tb_chest;

  localparam int WATCHDOG = 400000;

  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic flush = 1'b0;

  always #1.389 aclk = !aclk;

  // work items and pages
  logic                            wi_valid;
  logic                            wi_ready;
  logic [          `FI_LSWI_W-1:0] wi;
  logic                            done_valid;
  logic [           `FI_TAG_W-1:0] done_tag;
  logic [         `FI_ENTRY_W-1:0] done_entry;
  logic                            rd_valid;
  logic                            rd_ready;
  logic [          `FI_PAGE_W-1:0] rd_page;
  logic [            `FI_SC_W-1:0] rd_addr;
  logic                            rd_rvalid;
  logic [     `FI_PAGE_WORD_W-1:0] rd_rdata;
  logic [ `FI_NPAGE*`FI_HDR_W-1:0] page_hdr;

  // pilots
  logic                            pil_setup_valid;
  logic                            pil_setup_ready;
  logic [       3*`FI_CINIT_W-1:0] pil_setup_cinit;
  logic [                    15:0] pil_setup_start;
  logic [                    15:0] pil_setup_pattern;
  logic [                    23:0] pil_setup_ports;
  logic [            `FI_SC_W-1:0] pil_setup_nsc;
  logic                            pil_valid;
  logic                            pil_ready;
  logic [           `FI_PIL_W-1:0] pil_data;

  // comb, rows, covariance
  logic                            comb_valid;
  logic                            comb_ready;
  logic [`FI_NLINK*`FI_CPLX_W-1:0] comb_data;
  logic                            comb_first;
  logic [                    31:0] comb_ctrl;
  logic                            row_valid;
  logic                            row_ready;
  logic [         `FI_ENTRY_W-1:0] row_entry;
  logic [            `FI_SC_W-1:0] row_sc;
  logic [`FI_NLINK*`FI_CPLX_W-1:0] row_h;
  logic                            row_last;
  logic [`FI_NLAYER*`FI_EXP_W-1:0] row_exp;
  logic [        `FI_RSCALE_W-1:0] row_rscale;
  logic                            cov_valid;
  logic [         `FI_ENTRY_W-1:0] cov_entry;
  logic [                     7:0] cov_bundle;
  logic [       `FI_COV_REC_W-1:0] cov_rec;

  // measurements and reports
  logic                            pil_cfo_valid;
  logic [                    15:0] pil_cfo;
  logic                            fpt_valid;
  logic [                    15:0] fpt_timing;
  logic [           `FI_SYM_W-1:0] pil_sym;
  logic [          `FI_SLOT_W-1:0] pil_slot;
  logic                            rep_valid;
  logic                            rep_ready;
  logic [           `FI_REP_W-1:0] rep_data;

  // coefficients and reads
  logic                            coef_valid;
  logic [     `FI_COEF_ADDR_W-1:0] coef_addr;
  logic [     `FI_COEF_DATA_W-1:0] coef_data;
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

  fi_pilot u_pilot (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .setup_valid  (pil_setup_valid),
      .setup_ready  (pil_setup_ready),
      .setup_cinit  (pil_setup_cinit),
      .setup_start  (pil_setup_start),
      .setup_pattern(pil_setup_pattern),
      .setup_ports  (pil_setup_ports),
      .setup_nsc    (pil_setup_nsc),
      .pil_valid    (pil_valid),
      .pil_ready    (pil_ready),
      .pil_data     (pil_data)
  );

  fi_ls u_ls (
      .aclk             (aclk),
      .aresetn          (aresetn),
      .flush            (flush),
      .wi_valid         (wi_valid),
      .wi_ready         (wi_ready),
      .wi               (wi),
      .done_valid       (done_valid),
      .done_tag         (done_tag),
      .done_entry       (done_entry),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_page          (rd_page),
      .rd_addr          (rd_addr),
      .rd_rvalid        (rd_rvalid),
      .rd_rdata         (rd_rdata),
      .page_hdr         (page_hdr),
      .pil_setup_valid  (pil_setup_valid),
      .pil_setup_ready  (pil_setup_ready),
      .pil_setup_cinit  (pil_setup_cinit),
      .pil_setup_start  (pil_setup_start),
      .pil_setup_pattern(pil_setup_pattern),
      .pil_setup_ports  (pil_setup_ports),
      .pil_setup_nsc    (pil_setup_nsc),
      .pil_valid        (pil_valid),
      .pil_ready        (pil_ready),
      .pil_data         (pil_data),
      .comb_valid       (comb_valid),
      .comb_ready       (comb_ready),
      .comb_data        (comb_data),
      .comb_first       (comb_first),
      .comb_ctrl        (comb_ctrl),
      .row_valid        (row_valid),
      .row_ready        (row_ready),
      .row_sc           (row_sc),
      .row_h            (row_h),
      .row_last         (row_last),
      .row_rscale       (row_rscale),
      .cov_valid        (cov_valid),
      .cov_entry        (cov_entry),
      .cov_bundle       (cov_bundle),
      .cov_rec          (cov_rec),
      .pil_cfo_valid    (pil_cfo_valid),
      .pil_cfo          (pil_cfo),
      .fpt_valid        (fpt_valid),
      .fpt_timing       (fpt_timing),
      .pil_sym          (pil_sym),
      .pil_slot         (pil_slot),
      .place_valid      (1'b0),
      .place_epoch      (2'd0),
      .rep_valid        (rep_valid),
      .rep_ready        (rep_ready),
      .rep_data         (rep_data)
  );

  fi_finterp u_finterp (
      .aclk      (aclk),
      .aresetn   (aresetn),
      .flush     (flush),
      .coef_valid(coef_valid),
      .coef_addr (coef_addr),
      .coef_data (coef_data),
      .comb_valid(comb_valid),
      .comb_ready(comb_ready),
      .comb_data (comb_data),
      .comb_first(comb_first),
      .comb_ctrl (comb_ctrl),
      .row_valid (row_valid),
      .row_ready (row_ready),
      .row_entry (row_entry),
      .row_sc    (row_sc),
      .row_h     (row_h),
      .row_last  (row_last),
      .row_exp   (row_exp),
      .row_rscale(row_rscale)
  );

  fi_tinterp u_tinterp (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .coef_valid   (coef_valid),
      .coef_addr    (coef_addr),
      .coef_data    (coef_data),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_entry    (row_entry),
      .row_sc       (row_sc),
      .row_h        (row_h),
      .row_exp      (row_exp),
      .cov_valid    (cov_valid),
      .cov_entry    (cov_entry),
      .cov_bundle   (cov_bundle),
      .cov_rec      (cov_rec),
      .ti_set_valid (ti_set_valid),
      .ti_set_ready (ti_set_ready),
      .ti_set       (ti_set),
      .ti_rd_valid  (ti_rd_valid),
      .ti_rd_ready  (ti_rd_ready),
      .ti_rd_sc     (ti_rd_sc),
      .ti_rsp_valid (ti_rsp_valid),
      .ti_rsp_h     (ti_rsp_h),
      .ti_rsp_exp   (ti_rsp_exp),
      .ti_rsp_cov   (ti_rsp_cov),
      .ti_rsp_bstart(ti_rsp_bstart)
  );

  // page ring model: random acceptance and return delay, words in order
  logic [127:0] page_mem[`FI_NPAGE][`FI_NSC_MAX];
  longint unsigned cycle = 0;
  longint unsigned due[$];
  logic [127:0] ret_word[$];
  int unsigned rd_accept_pct = 70;

  always @(posedge aclk) cycle <= cycle + 1;

  always @(posedge aclk) begin
    rd_ready  <= aresetn && ($urandom_range(99) < rd_accept_pct);
    rd_rvalid <= 1'b0;
    if (!aresetn || flush) begin
      due.delete();
      ret_word.delete();
    end else begin
      if (rd_valid && rd_ready) begin
        longint unsigned when = cycle + 1 + $urandom_range(3);
        if (due.size() > 0 && when <= due[$]) when = due[$] + 1;
        due.push_back(when);
        ret_word.push_back(page_mem[rd_page][rd_addr]);
      end
      if (due.size() > 0 && due[0] <= cycle) begin
        rd_rvalid <= 1'b1;
        rd_rdata  <= ret_word.pop_front();
        void'(due.pop_front());
      end
    end
  end

  // scoreboard state: the items sent and not yet checked off, oldest first
  ls_item pending[$];
  bit ignore_outputs = 0;
  int errors = 0;
  int case_errors = 0;
  int reports = 0;
  int max_print = 8;
  string case_note = "";

  // On a flat channel without noise the delay spread must be zero and the first-path timing
  // must equal the mean delay, both within the case's limit. These are checked against the rule
  // itself, so a fault that the model shares with the RTL still fails.
  int flat_limit = -1;

  // On a static channel without noise the Doppler must stay within the case's limit (Hz).
  int static_limit = -1;

  task automatic fail(string text);
    case_errors++;
    if (case_errors <= max_print) $display("  error: %s", text);
  endtask

  // rows and covariance records come in item order, so they belong to the oldest item that
  // still expects some
  function automatic ls_item row_owner();
    foreach (pending[i]) if (pending[i].row_sc.size() != 0) return pending[i];
    return null;
  endfunction

  function automatic ls_item cov_owner();
    foreach (pending[i]) if (pending[i].cov_rec.size() != 0) return pending[i];
    return null;
  endfunction

  function automatic ls_item report_owner();
    foreach (pending[i]) if (!pending[i].rep_seen) return pending[i];
    return null;
  endfunction

  // the measurement pulses of an item come after the done pulse of the item before it
  function automatic ls_item done_owner();
    foreach (pending[i]) if (!pending[i].done_seen) return pending[i];
    return null;
  endfunction

  // rows as fi_finterp hands them over
  always @(posedge aclk) begin
    if (aresetn && !flush && !ignore_outputs && row_valid && row_ready) begin
      ls_item item;
      item = row_owner();
      if (item == null) begin
        fail($sformatf("unexpected row at subcarrier %0d", row_sc));
      end else begin
        int unsigned sc;
        logic [23:0] exp;
        logic [511:0] h;
        sc  = item.row_sc.pop_front();
        exp = item.row_exp.pop_front();
        h   = item.row_h.pop_front();
        if (row_sc !== sc[11:0] || row_h !== h || row_exp !== exp ||
            row_entry !== item.entry[2:0] || row_last !== (item.row_sc.size() == 0)) begin
          fail($sformatf(
               "row %0d: got sc %0d exp %h h %h, expected sc %0d exp %h h %h",
               sc,
               row_sc,
               row_exp,
               row_h[63:0],
               sc,
               exp,
               h[63:0]
               ));
        end
      end
    end
  end

  // covariance records
  always @(posedge aclk) begin
    if (aresetn && !flush && !ignore_outputs && cov_valid) begin
      ls_item item;
      item = cov_owner();
      if (item == null) begin
        fail("unexpected covariance record");
      end else begin
        int unsigned bundle;
        logic [`FI_COV_REC_W-1:0] rec;
        bundle = item.cov_bundle.pop_front();
        rec = item.cov_rec.pop_front();
        if (cov_bundle !== bundle[7:0] || cov_rec !== rec || cov_entry !== item.entry[2:0]) begin
          fail($sformatf("bundle %0d: got %h, expected %h", bundle, cov_rec, rec));
        end
      end
    end
  end

  // rs records on the report port
  always @(posedge aclk) begin
    rep_ready <= $urandom_range(3) != 0;
    if (aresetn && !flush && !ignore_outputs && rep_valid && rep_ready) begin
      ls_item item;
      int spread;
      int doppler;
      item = report_owner();
      reports++;
      if (item != null) begin
        item.rep_seen = 1;
        if (rep_data[191:0] !== item.record || rep_data[255:192] !== 64'd0) begin
          fail($sformatf("rs record %h, expected %h", rep_data[191:0], item.record));
        end
        spread = int'($signed(rep_data[159:144]));
        if (flat_limit >= 0 && (spread < 0 || spread > flat_limit)) begin
          fail($sformatf("delay spread %0d on a flat channel", spread));
        end
        doppler = int'(rep_data[191:176]);
        if (static_limit >= 0 && doppler > static_limit) begin
          fail($sformatf("doppler %0d Hz on a static channel", doppler));
        end
      end
    end
  end

  // the loops get the symbol and slot of the page a measurement was taken on
  task automatic check_symbol(ls_item item);
    if (pil_sym !== item.wi[`FI_LSWI_SYM_LSB+:`FI_SYM_W] || pil_slot !== item.record[47:32]) begin
      fail($sformatf("measurement symbol %0d slot %0d unexpected", pil_sym, pil_slot));
    end
  endtask

  // done pulses, pilot phase and first-path timing to the loops
  always @(posedge aclk) begin
    if (aresetn && !flush && !ignore_outputs && pil_cfo_valid) begin
      ls_item item;
      item = done_owner();
      if (item == null || !item.has_cfo || pil_cfo !== item.cfo) begin
        fail($sformatf("pilot cfo %h unexpected", pil_cfo));
      end
      if (item != null) begin
        item.cfo_seen++;
        check_symbol(item);
      end
    end
    if (aresetn && !flush && !ignore_outputs && fpt_valid) begin
      ls_item item;
      int mean;
      int first;
      item = done_owner();
      if (item == null || !item.has_fpt || fpt_timing !== item.fpt) begin
        fail($sformatf("first-path timing %h unexpected", fpt_timing));
      end
      if (item != null) begin
        item.fpt_seen++;
        check_symbol(item);
        mean  = int'($signed(item.record[143:128]));
        first = int'($signed(fpt_timing));
        if (flat_limit >= 0 && (mean - first < 0 || mean - first > flat_limit)) begin
          fail($sformatf("first-path timing %0d, mean delay %0d on a flat channel", first, mean));
        end
      end
    end
    if (aresetn && !flush && !ignore_outputs && done_valid) begin
      ls_item item;
      item = done_owner();
      if (item == null) begin
        fail("unexpected done");
      end else begin
        item.done_seen = 1;
        if (done_tag !== item.tag[3:0] || done_entry !== item.entry[2:0]) fail("done tag or entry");
      end
    end
  end

  // idle cycles of the front end between the items of a stream, from the pilot handshakes
  bit measure_idle = 0;
  int unsigned stream_beats[$];
  longint unsigned beats_seen = 0;
  longint unsigned last_beat_at = 0;
  longint unsigned idle_cycles = 0;
  longint unsigned idle_most = 0;
  int boundary = 0;

  always @(posedge aclk) begin
    if (measure_idle && pil_valid && pil_ready) begin
      if (boundary < stream_beats.size() && beats_seen == stream_beats[boundary]) begin
        idle_cycles += cycle - last_beat_at - 1;
        if (cycle - last_beat_at - 1 > idle_most) idle_most = cycle - last_beat_at - 1;
        boundary++;
      end
      beats_seen++;
      last_beat_at = cycle;
    end
  end

  // drivers
  task automatic reset_block();
    aresetn <= 1'b0;
    wi_valid <= 1'b0;
    ti_set_valid <= 1'b0;
    ti_rd_valid <= 1'b0;
    coef_valid <= 1'b0;
    repeat (6) @(posedge aclk);
    aresetn <= 1'b1;
    @(posedge aclk);
  endtask

  task automatic load_case(chest_case c);
    int k = 0;
    for (int p = 0; p < c.page_id.size(); p++) begin
      for (int i = 0; i < c.page_len[p]; i++) page_mem[c.page_id[p]][i] = c.page_words[k++];
    end
    page_hdr = '0;
    for (int h = 0; h < c.hdr_page.size(); h++) page_hdr[`FI_HDR_W*c.hdr_page[h]+:64] = c.hdr_word[h];
    for (int i = 0; i < c.coef_addr.size(); i++) begin
      coef_valid <= 1'b1;
      coef_addr  <= c.coef_addr[i][11:0];
      coef_data  <= c.coef_data[i];
      @(posedge aclk);
    end
    coef_valid <= 1'b0;
  endtask

  task automatic check_item(ls_item item);
    if (item.cfo_seen != int'(item.has_cfo)) fail("pilot cfo count");
    if (item.fpt_seen != int'(item.has_fpt)) fail("first-path timing count");
    if (!item.rep_seen) fail("rs record missing");
    if (item.row_sc.size() != 0) fail($sformatf("%0d rows missing", item.row_sc.size()));
    if (item.cov_rec.size() != 0)
      fail($sformatf("%0d covariance records missing", item.cov_rec.size()));
  endtask

  task automatic wait_done(ls_item item, output bit ok);
    int waited = 0;
    ok = 1;
    while (!item.done_seen) begin
      @(posedge aclk);
      if (++waited > WATCHDOG) begin
        fail("watchdog: work item never done");
        ok = 0;
        return;
      end
    end
    // the report follows the done pulse
    waited = 0;
    while (!item.rep_seen && waited < 100) begin
      @(posedge aclk);
      waited++;
    end
    repeat (2) @(posedge aclk);
  endtask

  task automatic run_item(ls_item item, output bit ok);
    pending.push_back(item);
    repeat ($urandom_range(20)) @(posedge aclk);
    wi_valid <= 1'b1;
    wi <= item.wi;
    do @(posedge aclk); while (!(wi_valid && wi_ready));
    wi_valid <= 1'b0;
    wait_done(item, ok);
    if (ok) check_item(item);
    pending.delete();
  endtask

  // every item of the case back to back, with the idle cycles between them measured
  task automatic run_stream(chest_case c, output bit ok);
    int unsigned total = 0;
    ls_item items[$];
    ok = 1;
    stream_beats.delete();
    foreach (c.items[i]) begin
      items.push_back(c.items[i].copy());
      pending.push_back(items[i]);
      total += 12 * ((c.items[i].wi >> (`FI_LSWI_PRB_LSB + 9)) & 9'h1ff);
      stream_beats.push_back(total);
    end
    void'(stream_beats.pop_back());
    beats_seen = 0;
    idle_cycles = 0;
    idle_most = 0;
    boundary = 0;
    measure_idle = 1;
    rd_accept_pct = 100;
    foreach (items[i]) begin
      wi_valid <= 1'b1;
      wi <= items[i].wi;
      do @(posedge aclk); while (!(wi_valid && wi_ready));
    end
    wi_valid <= 1'b0;
    foreach (items[i]) begin
      wait_done(items[i], ok);
      if (!ok) break;
    end
    measure_idle = 0;
    rd_accept_pct = 70;
    if (ok) begin
      foreach (items[i]) check_item(items[i]);
      if (boundary != stream_beats.size()) fail("pilot handshakes of the stream missing");
      case_note = $sformatf(" (%0d idle cycles between %0d items, at most %0d a boundary, bound %0d)",
                            idle_cycles, items.size(), idle_most, c.stream_bound);
      if (idle_most > c.stream_bound) fail("front end idle too long between items");
    end
    pending.delete();
  endtask

  task automatic run_reads(ti_item read);
    int issued = 0;
    int checked = 0;
    int waited = 0;
    longint unsigned sent_at[$];
    ti_set_valid <= 1'b1;
    ti_set <= read.set;
    do @(posedge aclk); while (!(ti_set_valid && ti_set_ready));
    ti_set_valid <= 1'b0;
    fork
      begin
        while (issued < read.sc.size()) begin
          ti_rd_valid <= ($urandom_range(3) != 0);
          ti_rd_sc <= read.sc[issued][11:0];
          @(posedge aclk);
          if (ti_rd_valid && ti_rd_ready) begin
            sent_at.push_back(cycle);
            issued++;
          end
        end
        ti_rd_valid <= 1'b0;
      end
      begin
        while (checked < read.sc.size() && waited < WATCHDOG) begin
          @(posedge aclk);
          waited++;
          if (ti_rsp_valid) begin
            if (sent_at.size() == 0 || cycle - sent_at[0] != 6) begin
              fail("response latency is not six cycles");
            end
            if (sent_at.size() != 0) void'(sent_at.pop_front());
            if (ti_rsp_h !== read.h[checked] || ti_rsp_exp !== read.exp[checked] ||
                ti_rsp_cov !== read.cov[checked] || ti_rsp_bstart !== read.bstart[checked]) begin
              fail($sformatf(
                   "read of subcarrier %0d: h %h exp %h bstart %b cov %h, expected %h %h %b %h",
                   read.sc[checked],
                   ti_rsp_h[63:0],
                   ti_rsp_exp,
                   ti_rsp_bstart,
                   ti_rsp_cov[63:0],
                   read.h[checked][63:0],
                   read.exp[checked],
                   read.bstart[checked],
                   read.cov[checked][63:0]
                   ));
            end
            checked++;
          end
        end
        if (checked < read.sc.size()) fail("watchdog: reads not answered");
      end
    join
  endtask

  // flush in mid-work-item: the block must come back and run the case again
  task automatic flush_mid_item(chest_case c);
    wi_valid <= 1'b1;
    wi <= c.items[0].wi;
    ignore_outputs = 1;
    do @(posedge aclk); while (!(wi_valid && wi_ready));
    wi_valid <= 1'b0;
    repeat (40 + $urandom_range(200)) @(posedge aclk);
    flush <= 1'b1;
    repeat (6) @(posedge aclk);
    flush <= 1'b0;
    @(posedge aclk);
    ignore_outputs = 0;
    if (!wi_ready || !ti_set_ready) fail("not idle after flush");
  endtask

  int passed = 0;
  int failed = 0;

  task automatic run_case(chest_case c, bit with_reset, string label);
    bit ok;
    case_errors = 0;
    case_note = "";
    flat_limit = c.flat_limit;
    static_limit = c.static_limit;
    if (with_reset) reset_block();
    load_case(c);
    if (c.stream_bound >= 0) begin
      run_stream(c, ok);
    end else begin
      foreach (c.items[i]) begin
        run_item(c.items[i].copy(), ok);
        if (!ok) break;
      end
    end
    foreach (c.reads[i]) run_reads(c.reads[i]);
    if (case_errors == 0) begin
      $display("TEST %s PASS%s", label, case_note);
      passed++;
    end else begin
      $display("TEST %s FAIL (%0d errors)%s", label, case_errors, case_note);
      failed++;
    end
  endtask

  initial begin
    case_reader reader = new();
    string path;
    int count;
    if (!$value$plusargs("cases=%s", path)) path = "build/chest/cases.txt";
    void'($value$plusargs("print=%d", max_print));
    wi_valid = 1'b0;
    ti_set_valid = 1'b0;
    ti_rd_valid = 1'b0;
    coef_valid = 1'b0;
    page_hdr = '0;
    count = reader.load(path);
    if (count == 0) begin
      $display("TEST load_cases FAIL (no cases in %s)", path);
      $display("chest: 0 passed, 1 failed");
      $finish;
    end
    foreach (reader.cases[i]) run_case(reader.cases[i], 1'b1, reader.cases[i].name);

    // flush in mid-traffic, then the same job again without a reset
    case_errors = 0;
    reset_block();
    load_case(reader.cases[0]);
    flush_mid_item(reader.cases[0]);
    if (case_errors == 0) run_case(reader.cases[0], 1'b0, "flush_then_rerun");
    else begin
      $display("TEST flush_then_rerun FAIL");
      failed++;
    end

    // reset in mid-traffic, then the job again at once
    case_errors = 0;
    wi_valid <= 1'b1;
    wi <= reader.cases[1].items[0].wi;
    ignore_outputs = 1;
    do @(posedge aclk); while (!(wi_valid && wi_ready));
    wi_valid <= 1'b0;
    repeat (100) @(posedge aclk);
    aresetn <= 1'b0;
    @(posedge aclk);
    ignore_outputs = 0;
    run_case(reader.cases[1], 1'b1, "reset_then_rerun");

    // flush with one item in the tail and the next in the front end, then the stream again
    foreach (reader.cases[i]) begin
      if (reader.cases[i].stream_bound >= 0) begin
        chest_case c;
        c = reader.cases[i];
        case_errors = 0;
        reset_block();
        load_case(c);
        ignore_outputs = 1;
        for (int k = 0; k < 2; k++) begin
          wi_valid <= 1'b1;
          wi <= c.items[k].wi;
          do @(posedge aclk); while (!(wi_valid && wi_ready));
        end
        wi_valid <= 1'b0;
        repeat (4900 + $urandom_range(300)) @(posedge aclk);
        flush <= 1'b1;
        repeat (6) @(posedge aclk);
        flush <= 1'b0;
        @(posedge aclk);
        ignore_outputs = 0;
        if (!wi_ready) fail("not idle after flush");
        if (case_errors == 0) run_case(c, 1'b0, "flush_mid_stream");
        else begin
          $display("TEST flush_mid_stream FAIL");
          failed++;
        end
        break;
      end
    end

    $display("chest: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // overall watchdog
  initial begin
    repeat (20000000) @(posedge aclk);
    $display("TEST watchdog FAIL (simulation did not finish)");
    $display("chest: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule

bind fi_pilot fi_pilot_sva u_pilot_sva (.*);
bind fi_ls fi_ls_sva u_ls_sva (.*);
bind fi_finterp fi_finterp_sva u_finterp_sva (.*);
bind fi_finterp_plan fi_finterp_plan_sva u_finterp_plan_sva (.*);
bind fi_finterp_filter fi_finterp_filter_sva u_finterp_filter_sva (.*);
bind fi_tinterp fi_tinterp_sva u_tinterp_sva (.*);
