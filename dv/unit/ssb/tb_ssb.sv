`include "fi_defs.vh"

module tb_ssb;

  localparam int WATCHDOG = 300000;

  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic flush = 1'b0;
  logic idle;
  logic wi_valid = 1'b0;
  logic wi_ready;
  logic [`FI_SSBWI_W-1:0] wi = '0;
  logic done_valid;
  logic [`FI_TAG_W-1:0] done_tag;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [`FI_PAGE_W-1:0] rd_page;
  logic [`FI_SC_W-1:0] rd_addr;
  logic rd_rvalid = 1'b0;
  logic [`FI_PAGE_WORD_W-1:0] rd_rdata = '0;
  logic [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr = '0;
  logic m_pbch_tvalid;
  logic m_pbch_tready = 1'b0;
  logic [`FI_PBCH_TDATA_W-1:0] m_pbch_tdata;
  logic [`FI_PBCH_TUSER_W-1:0] m_pbch_tuser;
  logic m_pbch_tlast;
  logic rep_valid;
  logic rep_ready = 1'b0;
  logic [`FI_REP_W-1:0] rep_data;

  always #1 aclk = !aclk;

  fi_ssb dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .idle         (idle),
      .wi_valid     (wi_valid),
      .wi_ready     (wi_ready),
      .wi           (wi),
      .done_valid   (done_valid),
      .done_tag     (done_tag),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_page      (rd_page),
      .rd_addr      (rd_addr),
      .rd_rvalid    (rd_rvalid),
      .rd_rdata     (rd_rdata),
      .page_hdr     (page_hdr),
      .m_pbch_tvalid(m_pbch_tvalid),
      .m_pbch_tready(m_pbch_tready),
      .m_pbch_tdata (m_pbch_tdata),
      .m_pbch_tuser (m_pbch_tuser),
      .m_pbch_tlast (m_pbch_tlast),
      .rep_valid    (rep_valid),
      .rep_ready    (rep_ready),
      .rep_data     (rep_data)
  );

  // one precomputed job
  class ssb_case;
    string name;
    int tag, nid2, lmax, nid1v, nid1, slot, first, kssb;
    int pages[4];
    int exps[16];
    int flush_at, backpressure;
    logic [127:0] words[4][240];
    logic [63:0] tdata[432];
    logic [31:0] tuser[432];
    bit tlast[432];
    logic [31:0] record[8];

    function bit load(string path);
      int fd, code;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      code = $fscanf(fd, "%d %d %d %d %d %d %d %d\n", tag, nid2, lmax, nid1v, nid1, slot, first, kssb);
      if (code != 8) return 0;
      code = $fscanf(fd, "%d %d %d %d\n", pages[0], pages[1], pages[2], pages[3]);
      if (code != 4) return 0;
      for (int i = 0; i < 16; i++) begin
        code = $fscanf(fd, "%d", exps[i]);
        if (code != 1) return 0;
      end
      code = $fscanf(fd, "%d %d\n", flush_at, backpressure);
      if (code != 2) return 0;
      for (int s = 0; s < 4; s++) begin
        for (int k = 0; k < 240; k++) begin
          code = $fscanf(fd, "%h\n", words[s][k]);
          if (code != 1) return 0;
        end
      end
      for (int i = 0; i < 432; i++) begin
        int last;
        code = $fscanf(fd, "%h %h %d\n", tdata[i], tuser[i], last);
        if (code != 3) return 0;
        tlast[i] = last[0];
      end
      for (int i = 0; i < 8; i++) begin
        code = $fscanf(fd, "%h", record[i]);
        if (code != 1) return 0;
      end
      $fclose(fd);
      return 1;
    endfunction

    function logic [`FI_SSBWI_W-1:0] item();
      logic [`FI_SSBWI_W-1:0] w = '0;
      w[`FI_SSBWI_TAG_LSB+:4] = tag[3:0];
      for (int i = 0; i < 4; i++) w[`FI_SSBWI_PAGES_LSB+5*i+:5] = pages[i][4:0];
      w[`FI_SSBWI_KSSB_LSB+:12] = kssb[11:0];
      w[`FI_SSBWI_NID2_LSB+:2] = nid2[1:0];
      w[`FI_SSBWI_LMAX_LSB] = lmax[0];
      w[`FI_SSBWI_NID1V_LSB] = nid1v[0];
      w[`FI_SSBWI_NID1_LSB+:9] = nid1[8:0];
      w[`FI_SSBWI_SLOT_LSB+:16] = slot[15:0];
      w[`FI_SSBWI_FIRST_LSB+:4] = first[3:0];
      return w;
    endfunction
  endclass

  ssb_case cur;
  int passed = 0;
  int failed = 0;
  int case_cycles = 0;
  int read_errors = 0;
  int ready_percent = 70;
  int tready_percent = 100;

  always @(posedge aclk) case_cycles <= case_cycles + 1;

  // page ring reader: random acceptance, in-order words after 1 to 4 cycles
  typedef struct {
    logic [127:0] data;
    int due;
  } rsp_t;
  rsp_t rsp_q[$];

  function automatic logic [127:0] page_word(int page, int addr);
    for (int s = 0; s < 4; s++) begin
      if (cur != null && cur.pages[s] == page && addr >= cur.kssb && addr < cur.kssb + 240) begin
        return cur.words[s][addr-cur.kssb];
      end
    end
    read_errors++;
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  always @(posedge aclk) begin
    rd_rvalid <= 1'b0;
    if (!aresetn) begin
      rsp_q.delete();
      rd_ready <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) begin
        rsp_t r;
        r.data = page_word(rd_page, rd_addr);
        r.due = case_cycles + 1 + ($urandom % 4);
        if (rsp_q.size() > 0 && rsp_q[$].due >= r.due) r.due = rsp_q[$].due + 1;
        rsp_q.push_back(r);
      end
      if (rsp_q.size() > 0 && rsp_q[0].due <= case_cycles) begin
        rd_rvalid <= 1'b1;
        rd_rdata  <= rsp_q[0].data;
        void'(rsp_q.pop_front());
      end
      rd_ready <= ($urandom % 100) < ready_percent;
    end
  end

  // output monitor
  int beats = 0;
  int beat_errors = 0;
  int aborts = 0;
  int dones = 0;
  int records = 0;
  int record_errors = 0;
  bit in_flush = 0;
  bit flush_seen = 0;
  int at_flush_mon = 0;

  always @(posedge aclk) begin
    if (aresetn) begin
      m_pbch_tready <= ($urandom % 100) < tready_percent;
      rep_ready <= ($urandom % 4) != 0;
    end else begin
      m_pbch_tready <= 1'b0;
      rep_ready <= 1'b0;
    end
    if (flush && !flush_seen) begin
      flush_seen = 1;
      at_flush_mon = beats;
    end
    if (aresetn && m_pbch_tvalid && m_pbch_tready) begin
      if (m_pbch_tuser[`FI_PBU_ABORT_LSB]) begin
        aborts++;
        if (!m_pbch_tlast || m_pbch_tdata != 64'd0 || !in_flush || m_pbch_tuser[`FI_PBU_TAG_LSB+:4] != cur.tag[3:0]) begin
          $display("FAIL %s: bad abort beat %h %h %b", cur.name, m_pbch_tdata, m_pbch_tuser, m_pbch_tlast);
          beat_errors++;
        end
      end else if (beats >= 432) begin
        $display("FAIL %s: beat beyond 432", cur.name);
        beat_errors++;
      end else begin
        if (m_pbch_tdata !== cur.tdata[beats] || m_pbch_tuser !== cur.tuser[beats] ||
            m_pbch_tlast !== cur.tlast[beats]) begin
          if (beat_errors < 5) begin
            $display("FAIL %s: beat %0d got %h %h %b expected %h %h %b", cur.name, beats, m_pbch_tdata,
                     m_pbch_tuser, m_pbch_tlast, cur.tdata[beats], cur.tuser[beats], cur.tlast[beats]);
          end
          beat_errors++;
        end
        beats++;
      end
    end
    if (aresetn && done_valid) begin
      dones++;
      if (done_tag != cur.tag[3:0]) begin
        $display("FAIL %s: done tag %0d", cur.name, done_tag);
        beat_errors++;
      end
    end
    if (aresetn && rep_valid && rep_ready) begin
      records++;
      for (int i = 0; i < 8; i++) begin
        if (rep_data[32*i+:32] !== cur.record[i]) begin
          $display("FAIL %s: record word %0d got %h expected %h", cur.name, i, rep_data[32*i+:32], cur.record[i]);
          record_errors++;
        end
      end
    end
  end

  task automatic reset_dut();
    aresetn <= 1'b0;
    repeat (4) @(posedge aclk);
    aresetn <= 1'b1;
    @(posedge aclk);
  endtask

  task automatic set_headers(ssb_case c);
    for (int p = 0; p < `FI_NPAGE; p++) begin
      page_hdr[`FI_HDR_W*p+:64] = {$urandom, $urandom};
    end
    for (int s = 0; s < 4; s++) begin
      for (int a = 0; a < 4; a++) begin
        page_hdr[`FI_HDR_W*c.pages[s]+`FI_HDR_EXP_LSB+6*a+:6] = c.exps[4*s+a][5:0];
      end
    end
  endtask

  task automatic issue(ssb_case c);
    wi <= c.item();
    wi_valid <= 1'b1;
    @(posedge aclk);
    while (!wi_ready) @(posedge aclk);
    wi_valid <= 1'b0;
  endtask

  task automatic clear_counts();
    beats = 0;
    beat_errors = 0;
    aborts = 0;
    dones = 0;
    records = 0;
    record_errors = 0;
    read_errors = 0;
    case_cycles = 0;
  endtask

  // full job, every beat and the record against the model
  task automatic run_full(ssb_case c, string label, output bit ok);
    clear_counts();
    issue(c);
    while (dones == 0 && case_cycles < WATCHDOG) @(posedge aclk);
    repeat (5) @(posedge aclk);
    ok = 1;
    if (dones != 1) begin
      $display("FAIL %s: %0d done pulses after %0d cycles", label, dones, case_cycles);
      ok = 0;
    end
    if (beats != 432 || beat_errors != 0 || aborts != 0) begin
      $display("FAIL %s: %0d beats, %0d wrong, %0d aborts", label, beats, beat_errors, aborts);
      ok = 0;
    end
    if (records != 1 || record_errors != 0) begin
      $display("FAIL %s: %0d records, %0d wrong words", label, records, record_errors);
      ok = 0;
    end
    if (read_errors != 0) begin
      $display("FAIL %s: %0d reads outside the ssb", label, read_errors);
      ok = 0;
    end
    if (!idle) begin
      $display("FAIL %s: not idle after the job", label);
      ok = 0;
    end
  endtask

  // flush after a number of beats (or early in the job when zero)
  task automatic run_flush(ssb_case c, output bit ok);
    int at_flush;
    bit open;
    clear_counts();
    issue(c);
    if (c.flush_at == 0) begin
      repeat (300) @(posedge aclk);
    end else begin
      while (beats < c.flush_at && case_cycles < WATCHDOG) @(posedge aclk);
    end
    flush_seen = 0;
    in_flush = 1;
    flush <= 1'b1;
    repeat (4) @(posedge aclk);
    while (!idle && case_cycles < WATCHDOG) @(posedge aclk);
    flush <= 1'b0;
    @(posedge aclk);
    in_flush = 0;
    repeat (20) @(posedge aclk);
    ok = 1;
    if (beat_errors != 0 || dones != 0 || records != 0) begin
      $display("FAIL %s: flush left %0d wrong beats, %0d done, %0d records", c.name, beat_errors, dones, records);
      ok = 0;
    end
    at_flush = at_flush_mon;
    open = (beats > 0);
    if (beats > at_flush + 1) begin
      $display("FAIL %s: %0d beats after the flush", c.name, beats - at_flush);
      ok = 0;
    end
    if (aborts != (open ? 1 : 0)) begin
      $display("FAIL %s: %0d aborted beats", c.name, aborts);
      ok = 0;
    end
    if (!idle || m_pbch_tvalid) begin
      $display("FAIL %s: not idle after the flush", c.name);
      ok = 0;
    end
  endtask

  initial begin
    string list_path;
    string names[$];
    string name;
    int fd;
    bit ok;
    if (!$value$plusargs("cases=%s", list_path)) list_path = "build/ssb/cases";
    fd = $fopen({list_path, "/ssb_list.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL ssb: case list missing");
      failed++;
    end else begin
      while ($fscanf(fd, "%s\n", name) == 1) names.push_back(name);
      $fclose(fd);
    end
    foreach (names[i]) begin
      ssb_case c;
      c = new();
      c.name = names[i];
      if (!c.load({list_path, "/", names[i], ".txt"})) begin
        $display("FAIL %s: case file unreadable", names[i]);
        failed++;
        continue;
      end
      cur = c;
      tready_percent = c.backpressure ? 40 : 100;
      ready_percent = c.backpressure ? 50 : 80;
      set_headers(c);
      // later jobs follow without a reset, one is cut by a reset in mid-job
      if (i == 0) reset_dut();
      if (c.name == "ssb_l4_known") begin
        clear_counts();
        issue(c);
        repeat (2000) @(posedge aclk);
        aresetn <= 1'b0;
        repeat (3) @(posedge aclk);
        if (m_pbch_tvalid || rd_valid || rep_valid || wi_ready) begin
          $display("FAIL %s: ports open in reset", c.name);
          failed++;
        end
        aresetn <= 1'b1;
      end
      if (c.flush_at >= 0) begin
        run_flush(c, ok);
        if (ok) run_full(c, {c.name, " after flush"}, ok);
      end else begin
        run_full(c, c.name, ok);
      end
      if (ok) begin
        string note;
        note = "";
        if (c.name == "ssb_l4_known") note = ", after a reset in mid-job";
        $display("PASS %s (%0d cycles%s)", c.name, case_cycles, note);
        passed++;
      end else begin
        failed++;
      end
    end
    $display("ssb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
