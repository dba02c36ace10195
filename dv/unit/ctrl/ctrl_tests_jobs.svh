// commit checks, page ownership, dispatch, configuration and flush tests

task automatic t_malformed();
  desc_t d;
  bit [1:0] resp;
  int tag;
  int cause;
  bit [31:0] value;
  reset();

  // one descriptor per rule
  d = Desc::pdsch(5, 14'h0004, 14'h3ff8);
  d[0][2:0] = 5;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_TYPE, $sformatf("type 5 refused, cause %0d", cause));

  d = Desc::pdsch(5, 14'h0000, 14'h3ff8);
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "empty rs mask");

  d = Desc::pdsch(5, 14'h0124 | 14'h0801, 14'h0002);
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "five rs estimates");

  d = Desc::pdsch(5, 14'h000c | 14'h0100, 14'h3000, 1, 0, 0, 1);
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "double symbols not in pairs");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8);
  d[2][3:1] = 3;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PATTERN, "comb spacing 3");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8);
  d[2][3:1] = 4;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PATTERN, "comb spacing 4 with fcc");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8, 2);
  d[2][3:1] = 4;
  d[2][12] = 0;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PORTS, "comb spacing 4 without fcc, fcc port");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8);
  d[2][6:4] = 1;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PATTERN, "groups past the period");

  d = Desc::pdsch(5, 14'h0004, 14'h3ffc);
  d[2][15:13] = 3'b011;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "data in rs symbol without room");

  // the data-room rule is a mask rule, so it wins over a pattern fault
  d = Desc::pdsch(5, 14'h0004, 14'h3ffc);
  d[2][15:13] = 3'b011;
  d[2][6:4] = 1;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "no data room and groups past the period");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8, 2);
  d[3][8+4+:4] = 4'b0000;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PORTS, "duplicate port");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8, 1);
  d[3][2:0] = 5;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PORTS, "rank 5");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8, 1);
  d[3][8+3] = 1;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PORTS, "time cover without double symbols");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8, 1, 0, 0, 0, 270, 4);
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_PRB, "prb range past n_prb");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8);
  d[4][20:18] = 5;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_BUNDLE, "bundle code 5");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8);
  d[6][9:8] = 3;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_MODE, "time mode 3");

  d = Desc::pdsch(5, 14'h0004, 14'h3ff8);
  d[5][7:0] = 0;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SCALE, "power scale 0");

  d = Desc::ssb(5, 2, 3200);
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SSB, "ssb past the carrier");

  d = Desc::ssb(5, 11);
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "ssb first symbol 11");

  d = Desc::trs(5, 14'h0044);
  d[1][20] = 1;
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "trs with data");

  d = Desc::hold(5, 0);
  commit(d, resp, tag, cause);
  score.check(resp == SLVERR && cause == C_SYMBOLS, "empty hold");

  bus.rd(R_CNT_REFUSED, value);
  score.check(value == 21, $sformatf("refused count %0d", value));
  expect_read(R_ERR_STATUS, 1, "commit bad status", 32'h7);
  expect_read(R_QUEUE, 0, "refused commits take no tag");
endtask

// random descriptors against the reference rules
task automatic t_random_descriptors();
  desc_t d;
  bit [1:0] resp;
  int tag;
  int cause;
  int expected;
  int accepted = 0;
  reset();
  for (int n = 0; n < 120; n++) begin
    case ($urandom_range(
        0, 2
    ))
      0: d = Desc::pdsch(100 + n, 14'h0004 | 14'h0100, 14'h3efb, $urandom_range(1, 2));
      1: d = Desc::pdcch(100 + n, 14'h0003);
      default: d = Desc::trs(100 + n, 14'h0044);
    endcase
    // disturb a few fields
    repeat ($urandom_range(
        0, 3
    )) begin
      int word = $urandom_range(0, 6);
      int bitpos = $urandom_range(0, 31);
      d[word][bitpos] = !d[word][bitpos];
    end
    expected = RefModel::desc_cause(d, 273);
    commit(d, resp, tag, cause);
    if (expected == C_NONE && accepted == 16) expected = C_FULL;
    score.check(
        cause == expected || (resp == OKAY && expected == C_NONE), $sformatf(
        "random descriptor %0d: cause %0d, expected %0d", n, resp == OKAY ? 0 : cause, expected));
    score.check((resp == OKAY) == (expected == C_NONE), $sformatf(
                "random descriptor %0d response", n));
    if (resp == OKAY) accepted++;
    if (accepted == 16) begin
      // make room again
      bus.wr(R_CTRL, 1);
      wait_cycles(60);
      accepted = 0;
    end
  end
endtask

task automatic t_queue_full();
  bit [1:0] resp;
  int tag;
  int cause;
  bit [31:0] value;
  reset();
  for (int n = 0; n < 16; n++) begin
    commit(Desc::hold(200 + n, 14'h0001), resp, tag, cause);
    score.check(resp == OKAY && tag == n, $sformatf("hold %0d takes tag %0d", n, tag));
  end
  commit(Desc::hold(300, 14'h0001), resp, tag, cause);
  score.check(resp == SLVERR && cause == C_FULL, "seventeenth commit refused full");
  expect_read(R_ERR_STATUS, 1 << 2, "commit full status", 32'h7);
  expect_read(R_QUEUE, 32'hffff0010, "queue full");
  expect_read(R_JOB_STATE, 32'h55555555, "all queued");
  // release one and commit again into the freed tag
  bus.wr(R_HOLD_RELEASE, 9);
  wait_cycles(10);
  commit(Desc::hold(301, 14'h0001), resp, tag, cause);
  score.check(resp == OKAY && tag == 9, $sformatf("freed tag reused, got %0d", tag));
  expect_read(R_JOB_STATE, 32'h55555555, "state after reuse");
  bus.write(R_HOLD_RELEASE, 15, resp);
  score.check(resp == OKAY, "release of tag 15");
  wait_cycles(10);
  bus.write(R_HOLD_RELEASE, 15, resp);
  score.check(resp == SLVERR, "release of a free tag refused");
  expect_read(R_ERR_STATUS, 1 << 10, "command error status", 1 << 10);
endtask

// two reader models on one page and a second job on the same page
task automatic t_page_readers();
  desc_t first;
  desc_t second;
  int tag_a;
  int tag_b;
  int page;
  bit [31:0] value;
  reset();
  vif.tl_running = 1;
  models.ls_stall = 1;
  models.eq_stall = 1;
  // data in the rs symbol through group 1, so ls and eq both read symbol 2
  first = Desc::pdsch(30, 14'h0004, 14'h000c);
  second = Desc::pdsch(30, 14'h0004, 14'h0008);
  commit_ok(first, tag_a, "first job");
  commit_ok(second, tag_b, "second job");
  models.symbol(30, 0);
  models.symbol(30, 1);
  models.announce(30, 2);
  wait_cycles(5);
  models.start_symbol(30, 2, page);
  wait_cycles(3);
  score.check(vif.page_free[page] == 0, "started page is busy");
  models.write_page(page);
  wait_cycles(3);
  score.check(vif.page_free[page] == 0, "page with three readers is not free");
  // the ls readers release first, the eq reader of the first job keeps it
  models.ls_stall = 0;
  wait_cycles(150);
  score.check(models.ls_log.size() == 2, $sformatf("two ls items, saw %0d", models.ls_log.size()));
  score.check(vif.page_free[page] == 0, "eq reader still holds the page");
  models.symbol(30, 3);
  models.eq_stall = 0;
  wait_queue_empty();
  score.check(vif.page_free[page] == 1, "page free after every reader");
  check_job(tag_a, first, O_DONE, "first job");
  check_job(tag_b, second, O_DONE, "second job");
  vif.tl_running = 0;
endtask

// a page released in one cycle is free to the writer from the second cycle after it
task automatic t_release_and_claim();
  desc_t d;
  int tag;
  int page;
  int seen_free;
  reset();
  vif.tl_running = 1;
  d = Desc::trs(40, 14'h0001);
  commit_ok(d, tag, "trs job");
  models.ls_latency = 1000;
  models.symbol(40, 0);
  page = models.page_of_sym[40*16+0];
  wait_cycles(10);
  // stretch the ls unit so the done lands on a known cycle
  wait (models.ls_pending_done.size() == 1);
  models.ls_pending_done[0] = vif.cycle + 5;
  seen_free = -1;
  for (int c = 0; c < 12; c++) begin
    @(negedge vif.aclk);
    #2;
    if (vif.ls_done_valid) begin
      score.check(vif.page_free[page] == 0, "page not free in the release cycle");
      @(negedge vif.aclk);
      #2;
      score.check(vif.page_free[page] == 0, "page not free in the cycle after the release");
      @(negedge vif.aclk);
      #2;
      score.check(vif.page_free[page] == 1, "page free in the second cycle after the release");
      seen_free = c;
      break;
    end
  end
  score.check(seen_free >= 0, "release seen");
  models.ls_latency = 20;
  wait_queue_empty();
  check_job(tag, d, O_DONE, "trs job");
  vif.tl_running = 0;
endtask

// commit one cycle before, in, and after the page start of a symbol it needs
task automatic t_commit_vs_start();
  for (int offset = -1; offset <= 1; offset++) begin
    desc_t d;
    bit [1:0] resp;
    int page;
    int tag;
    bit [31:0] value;
    reset();
    vif.tl_running = 1;
    d = Desc::pdsch(50, 14'h0004, 14'h0018);
    for (int i = 0; i < DESC_WORDS; i++) bus.wr(R_DESC0 + 4 * i, d[i]);
    models.symbol(50, 0);
    models.symbol(50, 1);
    models.announce(50, 2);
    bus.fast = 1;
    fork
      bus.write(R_COMMIT, 0, resp);
      begin
        // handshake in this cycle, decision two cycles later
        repeat (2 + offset) @(negedge vif.aclk);
        models.start_symbol(50, 2, page);
      end
    join
    bus.fast = 0;
    if (offset < 1) begin
      bus.rd(R_COMMIT, value);
      score.check(resp == SLVERR && value[20:16] == C_LATE, $sformatf(
                  "commit %0d cycle from the start refused late", offset));
      models.write_page(page);
      wait_cycles(3);
      score.check(vif.page_free[page] == 1, "page without readers free after write");
    end else begin
      score.check(resp == OKAY, "commit a cycle before the start accepted");
      wait_cycles(3);
      score.check(vif.page_free[page] == 0, "page counts the job");
      models.write_page(page);
      models.symbol(50, 3);
      models.symbol(50, 4);
      wait_queue_empty();
      bus.rd(R_COMMIT, value);
      check_job(value[3:0], d, O_DONE, "job before the start");
      score.check(vif.page_free[page] == 1, "page free after the job");
    end
    vif.tl_running = 0;
  end
endtask

// a pdsch scheduled by a pdcch of its own slot, committed under a hold
task automatic t_hold_late();
  desc_t hold;
  desc_t late;
  desc_t unheld;
  bit [1:0] resp;
  int tag_hold;
  int tag_late;
  int tag;
  int cause;
  reset();
  vif.tl_running = 1;
  hold = Desc::hold(60, 14'h3fff);
  commit_ok(hold, tag_hold, "hold");
  models.slot_run(60, 0, 13, 6);
  expect_read(R_STATE, 4 << 24, "four pages free while the hold claims the slot", 32'h1f000000);
  late = Desc::pdsch(60, 14'h0004, 14'h3ff8, 2, 1);
  commit_ok(late, tag_late, "late pdsch under the hold");
  unheld = Desc::pdsch(61, 14'h0004, 14'h0008);
  commit_ok(unheld, tag, "job of the next slot");
  wait_cycles(400);
  check_job(tag_late, late, O_DONE, "late pdsch");
  bus.wr(R_HOLD_RELEASE, tag_hold);
  wait_cycles(5);
  expect_read(R_PAGE_FREE, 32'h3ffff, "all pages free after the release");
  // without a hold the same commit is late
  commit(Desc::pdsch(60, 14'h0004, 14'h3ff8), resp, tag, cause);
  score.check(resp == SLVERR && cause == C_LATE, "late commit without a hold refused");
  bus.wr(R_CTRL, 1);
  wait_cycles(30);
  vif.tl_running = 0;
endtask

// a commit one cycle before, in and after the cycle in which a hold of a past slot retires
task automatic t_hold_retire_race();
  for (int offset = -1; offset <= 1; offset++) begin
    desc_t d;
    bit [1:0] resp;
    bit [31:0] value;
    int tag_hold;
    int page;
    record_t found[$];
    reset();
    vif.tl_running = 1;
    bus.wr(R_PLACE_CMD, 1);
    models.epoch = 1;
    models.page_epoch = 1;
    commit_ok(Desc::hold(5, 14'h3fff), tag_hold, "hold of a past slot");
    d = Desc::pdsch(5, 14'h0004, 14'h0018);
    for (int i = 0; i < DESC_WORDS; i++) bus.wr(R_DESC0 + 4 * i, d[i]);
    models.announce(10, 0);
    bus.fast = 1;
    fork
      bus.write(R_COMMIT, 0, resp);
      begin
        repeat (2 + offset) @(negedge vif.aclk);
        models.start_symbol(10, 0, page);
      end
    join
    bus.fast = 0;
    bus.rd(R_COMMIT, value);
    if (offset < 1) begin
      score.check(resp == SLVERR && value[20:16] == C_LATE, $sformatf(
                  "commit %0d cycle from the hold retirement refused late", offset));
    end else begin
      score.check(resp == OKAY, "commit a cycle before the hold retirement accepted");
    end
    models.write_page(page);
    models.slot_run(10, 1, 4, 6);
    wait_queue_empty();
    score.check(models.ls_log.size() == 0 && models.eq_log.size() == 0,
                "no work for the past slot");
    void'(models.job_records(tag_hold, found));
    score.check(found.size() == 1 && found[0].words[0][23:20] == O_LATE, "hold retired late");
    if (offset == 1) begin
      void'(models.job_records(value[3:0], found));
      score.check(found.size() == 1 && found[0].words[0][23:20] == O_LATE,
                  "job before the retirement retired late");
    end
    expect_read(R_PAGE_FREE, 32'h3ffff, "every page free");
    models.epoch = 0;
    models.page_epoch = 0;
    vif.tl_running = 0;
  end
endtask

// a hold release in the cycle of a page start for its slot
task automatic t_hold_release_race();
  int tag;
  int page0;
  int page1;
  bit [1:0] resp;
  reset();
  vif.tl_running = 1;
  commit_ok(Desc::hold(70, 14'h0003), tag, "hold");
  models.symbol(70, 0);
  page0 = models.page_of_sym[70*16+0];
  models.announce(70, 1);
  bus.fast = 1;
  fork
    bus.write(R_HOLD_RELEASE, tag, resp);
    begin
      @(negedge vif.aclk);
      models.start_symbol(70, 1, page1);
    end
  join
  bus.fast = 0;
  score.check(resp == OKAY, "hold release accepted");
  models.write_page(page1);
  wait_cycles(3);
  score.check(vif.page_free[page0] == 1, "held page released");
  score.check(vif.page_free[page1] == 1, "page started in the release cycle gets no hold");
  vif.tl_running = 0;
endtask

// pdsch with four dmrs and wiener weights, then a three-symbol pdcch
task automatic t_dr1_wiener();
  desc_t pdsch;
  desc_t pdcch;
  int tag_a;
  int tag_b;
  reset();
  vif.tl_running = 1;
  pdsch = Desc::pdsch(80, 14'h0924, 14'h36db, 2, 2, 0);
  pdcch = Desc::pdcch(80, 14'h0007);
  commit_ok(pdsch, tag_a, "pdsch");
  commit_ok(pdcch, tag_b, "pdcch");
  models.slot_run(80, 0, 13, 10);
  wait_queue_empty();
  check_job(tag_a, pdsch, O_DONE, "wiener pdsch");
  check_job(tag_b, pdcch, O_DONE, "pdcch");
  vif.tl_running = 0;
endtask

task automatic t_dr1_two_jobs();
  desc_t first;
  desc_t second;
  int tag_a;
  int tag_b;
  reset();
  vif.tl_running = 1;
  first = Desc::pdsch(90, 14'h0924, 14'h36db, 1, 2, 0);
  second = Desc::pdsch(90, 14'h0924, 14'h36db, 2, 1, 1, 0, 20, 30);
  commit_ok(first, tag_a, "first");
  commit_ok(second, tag_b, "second");
  models.slot_run(90, 0, 13, 10);
  wait_queue_empty();
  check_job(tag_a, first, O_DONE, "first four-dmrs job");
  check_job(tag_b, second, O_DONE, "second four-dmrs job");
  vif.tl_running = 0;
endtask

// three jobs triggered by one page are reserved and served in commit order
task automatic t_commit_order();
  desc_t jobs[3];
  int tags[3];
  int order[$];
  int entry;
  bit [31:0] value;
  reset();
  vif.tl_running = 1;
  jobs[0] = Desc::pdsch(95, 14'h0804, 14'h0018, 1, 0);
  jobs[1] = Desc::pdsch(95, 14'h0804, 14'h0018, 2, 0, 0, 0, 20, 30);
  jobs[2] = Desc::pdsch(95, 14'h0804, 14'h0018, 1, 0, 0, 0, 60, 8);
  for (int i = 0; i < 3; i++) commit_ok(jobs[i], tags[i], $sformatf("job %0d", i));
  models.ls_stall = 1;
  models.eq_stall = 1;
  models.slot_run(95, 0, 4, 10);

  // entries go out in reservation order, two for each job
  bus.rd(R_RESOURCES, value);
  score.check(value[15:0] == ((1 << tags[0]) | (1 << tags[1]) | (1 << tags[2])),
              "three jobs reserved");
  models.ls_stall = 0;
  wait_cycles(300);
  order.delete();
  foreach (models.ls_log[k]) order.push_back(models.ls_log[k].wi[`FI_LSWI_TAG_LSB+:4]);
  score.check(order.size() == 3, $sformatf("three ls items before the second rs, saw %0d",
                                           order.size()));
  for (int i = 0; i < 3 && i < order.size(); i++) begin
    score.check(order[i] == tags[i], $sformatf("ls item %0d for tag %0d, expected %0d", i,
                                                 order[i], tags[i]));
    entry = models.ls_log[i].wi[`FI_LSWI_ENTRY_LSB+:3];
    score.check(entry == 2 * i, $sformatf("job %0d reserved entry %0d first, expected %0d", i,
                                            entry, 2 * i));
  end

  // every data symbol is ready, so the jobs leave for fi_eq oldest first
  models.eq_stall = 0;
  wait_cycles(300);
  order.delete();
  foreach (models.eq_log[k]) begin
    int tag = models.eq_log[k].wi[`FI_EQWI_TAG_LSB+:4];
    if (!(tag inside {order})) order.push_back(tag);
  end
  score.check(models.eq_log.size() == 6, $sformatf("six eq items, saw %0d",
                                                   models.eq_log.size()));
  for (int i = 0; i < 3 && i < order.size(); i++) begin
    score.check(order[i] == tags[i], $sformatf("eq job %0d is tag %0d, expected %0d", i,
                                                 order[i], tags[i]));
  end
  models.slot_run(95, 5, 13, 10);
  wait_queue_empty();
  for (int i = 0; i < 3; i++) check_job(tags[i], jobs[i], O_DONE, $sformatf("job %0d", i));
  vif.tl_running = 0;
endtask

// a job for slot 20 committed before jobs for slots 18 and 19
task automatic t_cross_slot();
  desc_t jobs[3];
  int tags[3];
  int first_ls[3];
  reset();
  vif.tl_running = 1;
  jobs[0] = Desc::pdsch(20, 14'h0924, 14'h36db, 1, 0);
  jobs[1] = Desc::pdsch(18, 14'h0924, 14'h36db, 1, 1);
  jobs[2] = Desc::pdsch(19, 14'h0924, 14'h36db, 1, 2, 1);
  for (int i = 0; i < 3; i++) commit_ok(jobs[i], tags[i], "cross-slot job");
  for (int s = 18; s <= 20; s++) models.slot_run(s, 0, 13, 8);
  wait_queue_empty();
  for (int i = 0; i < 3; i++) begin
    check_job(tags[i], jobs[i], O_DONE, $sformatf("slot %0d job", jobs[i][0][31:16]));
    first_ls[i] = -1;
    foreach (models.ls_log[k]) begin
      if (models.ls_log[k].wi[3:0] == tags[i] && first_ls[i] < 0) first_ls[i] = k;
    end
  end
  score.check(first_ls[1] < first_ls[2] && first_ls[2] < first_ls[0],
              "slot 18 estimated before 19, and 19 before 20");
  vif.tl_running = 0;
endtask

task automatic t_ssb_job();
  desc_t d;
  int tag;
  reset();
  vif.tl_running = 1;
  d = Desc::ssb(110, 2, 48, 2);
  commit_ok(d, tag, "ssb job");
  models.slot_run(110, 0, 6, 8);
  wait_queue_empty();
  score.check(models.ssb_log.size() == 1, "one ssb work item");
  if (models.ssb_log.size() == 1) begin
    bit [`FI_SSBWI_W-1:0] wi = models.ssb_log[0].wi;
    for (int k = 0; k < 4; k++)
    score.check(wi[`FI_SSBWI_PAGES_LSB+5*k+:5] == models.page_of_sym[110*16+2+k], "ssb page");
    score.check(wi[`FI_SSBWI_KSSB_LSB+:12] == 48, "ssb k_ssb");
    score.check(wi[`FI_SSBWI_NID2_LSB+:2] == 2, "ssb n_id2");
    score.check(wi[`FI_SSBWI_LMAX_LSB] == 1 && wi[`FI_SSBWI_NID1V_LSB] == 1, "ssb flags");
    score.check(wi[`FI_SSBWI_NID1_LSB+:9] == 123, "ssb n_id1");
    score.check(wi[`FI_SSBWI_SLOT_LSB+:16] == 110 && wi[`FI_SSBWI_FIRST_LSB+:4] == 2, "ssb slot");
  end
  check_job(tag, d, O_DONE, "ssb");
  // a lost ssb symbol fails the job
  d = Desc::ssb(111, 1);
  commit_ok(d, tag, "ssb job with a drop");
  models.symbol(111, 0);
  models.symbol(111, 1);
  models.symbol(111, 2, 8, 1);
  models.symbol(111, 3);
  models.symbol(111, 4);
  wait_queue_empty();
  check_job(tag, d, O_FAILED, "ssb with a dropped symbol");
  vif.tl_running = 0;
endtask

// dropped rs and data symbols
task automatic t_dropped_symbols();
  desc_t d;
  int tag;
  record_t found[$];
  reset();
  vif.tl_running = 1;
  d = Desc::pdsch(120, 14'h0084, 14'h3f7b, 1, 1, 0);
  commit_ok(d, tag, "job with drops");
  for (int s = 0; s < 14; s++) models.symbol(120, s, 8, (s == 2) || (s == 9));
  wait_queue_empty();
  check_job(tag, d, O_DONE, "dropped rs and data", (1 << 2) | (1 << 9));
  void'(models.job_records(tag, found));
  if (found.size() > 0) begin
    score.check(found[0].words[1][19:16] == 1, "one failed rs estimate");
    score.check(found[0].words[2][29:16] == ((1 << 2) | (1 << 9)), "dropped mask");
  end
  expect_read(R_CNT_PAGE_DROP, 2, "two drops counted");
  expect_read(R_ERR_STATUS, (1 << 4) | (1 << 7), "drop and job failed", (1 << 4) | (1 << 7));
  vif.tl_running = 0;
endtask

// a pair with one half dropped fails its estimate and gives back the page of the written half
task automatic t_dropped_pairs();
  desc_t d;
  int tag;
  record_t found[$];
  reset();
  vif.tl_running = 1;
  d = Desc::pdsch(122, 14'h060c, 14'h39f3, 1, 0, 0, 1);
  commit_ok(d, tag, "double-symbol job with drops");
  for (int s = 0; s < 14; s++) models.symbol(122, s, 8, (s == 2) || (s == 10));
  wait_queue_empty();
  wait_cycles(5);
  check_job(tag, d, O_DONE, "dropped halves of pairs", (1 << 2) | (1 << 10));
  void'(models.job_records(tag, found));
  if (found.size() > 0) begin
    score.check(found[0].words[1][19:16] == 2, "two failed rs estimates");
    score.check(found[0].words[2][29:16] == ((1 << 2) | (1 << 10)), "dropped mask of the pairs");
  end
  score.check(vif.page_free == {`FI_NPAGE{1'b1}}, $sformatf(
              "every page free after the job, free mask %h", vif.page_free));
  expect_read(R_CNT_PAGE_DROP, 2, "two drops in pairs counted");
  expect_read(R_ERR_STATUS, (1 << 4) | (1 << 7), "drop and job failed", (1 << 4) | (1 << 7));
  vif.tl_running = 0;
endtask

// retire at slot start after a numerology change, and a late job
task automatic t_retire();
  desc_t wide;
  desc_t late;
  int tag_wide;
  int tag_late;
  bit [1:0] resp;
  reset();
  vif.tl_running = 1;
  wide = Desc::pdsch(131, 14'h0004, 14'h0008, 1, 0, 0, 0, 100, 101);
  commit_ok(wide, tag_wide, "wide job");
  late = Desc::pdsch(133, 14'h0008, 14'h0010);
  commit_ok(late, tag_late, "job for slot 133");
  bus.wr(R_SH_NUMER, 1 | (12 << 4) | (51 << 16));
  bus.write(R_SH_ARM, 1, resp);
  score.check(resp == OKAY, "arm accepted");
  models.announce(130, 13);
  wait_cycles(2);
  score.check(vif.cfg_n_prb == 51, "narrow carrier active after the boundary");
  models.n_prb = 51;
  models.announce(131, 0);
  wait_cycles(20);
  // timeline jumps past slot 133
  models.symbol(134, 0);
  wait_queue_empty();
  check_job(tag_wide, wide, O_UNFIT, "unfit job");
  check_job(tag_late, late, O_LATE, "late job");
  expect_read(R_CNT_RETIRED, 2, "two retired");
  vif.tl_running = 0;
endtask

// timeline placed again while fi_fft still holds two events of the old placement
task automatic t_stale_epoch();
  desc_t first;
  desc_t second;
  int tag_first;
  int tag_second;
  int stale[2];
  reset();
  vif.tl_running = 1;
  first = Desc::pdsch(41, 14'h0008, 14'h0010);
  second = Desc::pdsch(41, 14'h0010, 14'h0040);
  commit_ok(first, tag_first, "job on symbol 3");
  commit_ok(second, tag_second, "job on symbol 4");
  models.announce(41, 3);
  models.announce(41, 5);
  place(32'h0, 41, 2);
  wait_cycles(4);
  models.epoch = 1;
  models.announce(41, 2);
  wait_cycles(8);

  // old pages of the jobs' slot and symbols
  models.page_epoch = 0;
  models.start_symbol(41, 3, stale[0]);
  wait_cycles(4);
  models.start_symbol(41, 5, stale[1]);
  wait_cycles(4);
  for (int i = 0; i < 2; i++) models.write_page(stale[i]);
  wait_cycles(3);
  for (int i = 0; i < 2; i++)
    score.check(vif.page_free[stale[i]], $sformatf("old page %0d free once written", stale[i]));
  expect_read(R_CNT_RETIRED, 0, "no job retired by an old page");

  models.page_epoch = 1;
  for (int s = 3; s <= 13; s++) models.symbol(41, s, 8);
  wait_queue_empty();
  check_job(tag_first, first, O_DONE, "job on symbol 3");
  check_job(tag_second, second, O_DONE, "job on symbol 4");
  bus.wr(R_CTRL, 1);
  wait_cycles(30);
  models.epoch = 0;
  models.page_epoch = 0;
  vif.tl_running = 0;
endtask

// arm before, in and after the boundary cycle, and an inconsistent arm
task automatic t_arm();
  bit [ 1:0] resp;
  bit [31:0] value;
  reset();
  // no timeline: applied at once
  bus.wr(R_SH_NUMER, 1 | (11 << 4) | (100 << 16));
  bus.write(R_SH_ARM, 1, resp);
  score.check(resp == OKAY, "arm without timeline");
  expect_read(R_ACT_NUMER, 1 | (11 << 4) | (100 << 16), "applied at once");
  // inconsistent sets
  bus.wr(R_SH_NUMER, 1 | (10 << 4) | (100 << 16));
  bus.write(R_SH_ARM, 1, resp);
  score.check(resp == SLVERR, "1024 points with 100 prbs refused");
  bus.wr(R_SH_NUMER, 0 | (12 << 4) | (273 << 16));
  bus.write(R_SH_ARM, 1, resp);
  score.check(resp == SLVERR, "273 prbs at 15 khz refused");
  bus.wr(R_SH_NUMER, 1 | (13 << 4) | (10 << 16));
  bus.write(R_SH_ARM, 1, resp);
  score.check(resp == SLVERR, "fft_log2 13 refused");
  bus.wr(R_SH_NUMER, 1 | (8 << 4) | (10 << 16));
  bus.wr(R_SH_NUMER + 4, 18);
  bus.write(R_SH_ARM, 1, resp);
  score.check(resp == SLVERR, "backoff of a full cp refused");
  expect_read(R_ERR_STATUS, 1 << 3, "arm bad status", 1 << 3);
  expect_read(R_ACT_NUMER, 1 | (11 << 4) | (100 << 16), "active set unchanged");
  bus.wr(R_SH_NUMER + 4, 4);

  // with the timeline running, the boundary cycle relative to the arm
  vif.tl_running = 1;
  for (int offset = -1; offset <= 1; offset++) begin
    int prb = 60 + offset;
    bus.wr(R_SH_NUMER, 1 | (12 << 4) | (prb << 16));
    bus.fast = 1;
    fork
      bus.write(R_SH_ARM, 1, resp);
      begin
        // arm executes one cycle after the handshake
        repeat (1 + offset) @(negedge vif.aclk);
        if (offset < 0) begin
          models.announce(200, 13);
        end else begin
          models.announce(200, 13);
        end
      end
    join
    bus.fast = 0;
    wait_cycles(2);
    if (offset == 1) begin
      score.check(vif.cfg_n_prb == prb, "arm a cycle before the boundary applied at it");
    end
    if (offset == 0) begin
      score.check(vif.cfg_n_prb != prb, "arm in the boundary cycle waits");
      expect_read(R_SH_ARM, 1, "still armed");
    end
    if (offset == -1) begin
      score.check(vif.cfg_n_prb != prb, "boundary before the arm does not apply it");
    end
    models.announce(201, 13);
    wait_cycles(2);
    score.check(vif.cfg_n_prb == prb, $sformatf("applied at the next boundary (offset %0d)", offset
                ));
    expect_read(R_SH_ARM, 0, "armed cleared");
  end
  // disarm
  bus.wr(R_SH_NUMER, 1 | (12 << 4) | (77 << 16));
  bus.wr(R_SH_ARM, 1);
  bus.wr(R_SH_ARM, 2);
  models.announce(202, 13);
  wait_cycles(2);
  score.check(vif.cfg_n_prb == 61, "disarmed set not applied");
  vif.tl_running = 0;
endtask

// flush with records waiting on a held-off m_meas
task automatic t_flush();
  int tags[3];
  bit [1:0] resp;
  int tag;
  int cause;
  int seen_flushed;
  int flush_cycles;
  bit [31:0] value;
  reset();
  models.meas_ready_pct = 0;
  for (int i = 0; i < 3; i++) commit_ok(Desc::hold(300 + i, 14'h0001), tags[i], "hold");
  // fill the record fifo with reports
  @(negedge vif.aclk);
  vif.lp_rep_valid = 1;
  vif.lp_rep_data = 0;
  vif.lp_rep_data[7:0] = 8'h03;
  vif.lp_rep_data[11:8] = 4;
  repeat (20) @(negedge vif.aclk);
  vif.lp_rep_valid = 0;
  bus.rd(R_CNT_MEAS_DROP, value);
  score.check(value > 0, "records dropped while m_meas is held off");
  // flush, with fi_eq busy for a while
  models.eq_stall = 1;
  models.eq_pending_done.push_back(vif.cycle + 40);
  models.eq_pending_tag.push_back(0);
  models.eq_open.push_back(0);
  bus.write(R_CTRL, 1, resp);
  flush_cycles = 0;
  fork
    begin
      wait (vif.flush == 1);
      while (vif.flush) begin
        @(negedge vif.aclk);
        flush_cycles++;
        #1;
        if (vif.flush)
          score.check(!vif.s_axil_awready && !vif.s_axil_arready && !vif.s_axil_wready,
                      "no handshake while flushing");
      end
    end
    begin
      wait_cycles(10);
      models.eq_stall = 0;
    end
  join
  models.eq_log.delete();
  models.eq_open.delete();
  score.check(flush_cycles >= 30, $sformatf("flush waits for fi_eq, lasted %0d", flush_cycles));
  models.meas_ready_pct = 100;
  wait_cycles(200);
  seen_flushed = 0;
  for (int i = 0; i < 3; i++) begin
    record_t found[$];
    void'(models.job_records(tags[i], found));
    if (found.size() == 1 && found[0].words[0][23:20] == O_FLUSHED) seen_flushed++;
  end
  score.check(seen_flushed == 3, $sformatf("%0d flushed records", seen_flushed));
  if (seen_flushed != 3) begin
    foreach (models.records[i]) $display("record %0d: %p", i, models.records[i].words);
  end
  expect_read(R_QUEUE, 0, "queue empty after flush");
  expect_read(R_CTRL, 0, "flush bit clear");
  expect_read(R_EVT_STATUS, 1 << 4, "flush done event", 1 << 4);
  expect_read(R_PAGE_FREE, 32'h3ffff, "pages free after flush");
  foreach (models.records[i]) begin
    score.check(models.records[i].words.size() == models.records[i].words[0][11:8],
                "record length matches its word count");
  end
  // traffic again
  commit(Desc::hold(400, 14'h0001), resp, tag, cause);
  score.check(resp == OKAY, "commit after flush");
endtask

// reset in mid-traffic and an access in the first cycle after it
task automatic t_reset_mid_traffic();
  desc_t d;
  int tag;
  bit [31:0] data;
  reset();
  vif.tl_running = 1;
  d = Desc::pdsch(500, 14'h0024, 14'h3fdb, 1, 1);
  commit_ok(d, tag, "job before reset");
  models.slot_run(500, 0, 6, 6);
  @(negedge vif.aclk);
  vif.aresetn = 0;
  models.drive_idle();
  #1;
  score.check(!vif.s_axil_awready && !vif.s_axil_arready && !vif.s_axil_wready,
              "no handshake in reset");
  repeat (3) @(negedge vif.aclk);
  #1;
  score.check(!vif.m_meas_tvalid && !vif.ls_wi_valid && !vif.eq_wi_valid && !vif.flush,
              "outputs idle in reset");
  score.check(vif.srch_rep_ready == 0 && vif.lp_rep_ready == 0, "report ports held off");
  @(negedge vif.aclk);
  vif.aresetn = 1;
  models.clear();
  // the first cycle after reset
  vif.s_axil_araddr  = R_ID;
  vif.s_axil_arvalid = 1;
  #1;
  score.check(vif.s_axil_arready == 1, "read accepted in the first cycle after reset");
  @(negedge vif.aclk);
  vif.s_axil_arvalid = 0;
  vif.s_axil_rready  = 1;
  @(negedge vif.aclk);
  score.check(vif.s_axil_rvalid && vif.s_axil_rdata == 32'h46495258, "identification after reset");
  @(negedge vif.aclk);
  vif.s_axil_rready = 0;
  expect_read(R_QUEUE, 0, "queue empty after reset");
  expect_read(R_PAGE_FREE, 32'h3ffff, "pages free after reset");
  vif.tl_running = 0;
endtask

// a reset of one clock edge while jobs hold their tags, work items are out and a job record
// is on m_meas
task automatic t_reset_one_edge();
  desc_t short_job;
  desc_t long_job;
  desc_t after;
  int short_tag;
  int long_tag;
  int tag;
  int waited;
  record_t found[$];
  reset();
  vif.tl_running = 1;
  models.meas_ready_pct = 30;
  short_job = Desc::pdsch(700, 14'h0001, 14'h000e, 1);
  long_job = Desc::pdsch(700, 14'h0001, 14'h3ffe, 2);
  commit_ok(short_job, short_tag, "short job before a one-edge reset");
  commit_ok(long_job, long_tag, "long job before a one-edge reset");
  models.slot_run(700, 0, 5, 10);
  waited = 0;
  while (!vif.m_meas_tvalid && waited < 2000) begin
    @(negedge vif.aclk);
    waited++;
  end
  score.check(vif.m_meas_tvalid, "job record on m_meas at the reset");
  score.check(models.job_records(long_tag, found) == 0, "long job holds its tag at the reset");
  score.check(models.eq_log.size() > 0, "data symbols sent before the reset");

  // aresetn low for exactly one rising edge
  vif.aresetn = 0;
  models.drive_idle();
  #2;
  models.clear();
  @(negedge vif.aclk);
  vif.aresetn = 1;
  vif.tl_running = 1;
  wait_cycles(20);
  expect_read(R_QUEUE, 0, "queue empty after a one-edge reset");
  expect_read(R_PAGE_FREE, 32'h3ffff, "pages free after a one-edge reset");
  score.check(models.records.size() == 0, "no record after a one-edge reset");

  // traffic again
  after = Desc::pdsch(701, 14'h0001, 14'h3ffe, 1);
  commit_ok(after, tag, "job after a one-edge reset");
  models.slot_run(701, 0, 13, 10);
  wait_queue_empty();
  check_job(tag, after, O_DONE, "job after a one-edge reset");
  foreach (models.records[i]) begin
    score.check(models.records[i].words.size() == models.records[i].words[0][11:8],
                "whole records after a one-edge reset");
  end
  models.meas_ready_pct = 100;
  vif.tl_running = 0;
endtask

// random jobs over several slots with random unit timing and m_meas backpressure
task automatic t_random_traffic();
  desc_t jobs[$];
  int tags[$];
  int first_slot = 600;
  int nslots = 6;
  reset();
  vif.tl_running = 1;
  models.meas_ready_pct = 70;
  models.ls_latency = 15;
  models.eq_latency = 25;
  for (int s = 0; s < nslots; s++) begin
    int count = $urandom_range(1, 3);
    for (int n = 0; n < count; n++) begin
      desc_t d;
      bit [13:0] rs = 0;
      bit [13:0] data;
      int tag;
      bit [1:0] resp;
      int cause;
      int nrs = $urandom_range(1, 4);
      int kind = $urandom_range(0, 9);
      while ($countones(rs) < nrs) rs[$urandom_range(0, 13)] = 1;
      data = $urandom() & ~rs;
      if (data == 0) data = ~rs;
      if (kind < 6)
        d = Desc::pdsch(
            first_slot + s,
            rs,
            data,
            $urandom_range(
                1, 2
            ),
            $urandom_range(
                0, 2
            ),
            $urandom_range(
                0, 1
            ),
            0,
            $urandom_range(
                0, 100
            ),
            $urandom_range(
                1, 150)
        );
      else if (kind < 8) d = Desc::pdcch(first_slot + s, 14'h0007 >> $urandom_range(0, 2));
      else if (kind < 9) d = Desc::trs(first_slot + s, 14'h0044);
      else d = Desc::ssb(first_slot + s, $urandom_range(0, 10));
      commit(d, resp, tag, cause);
      score.check(resp == OKAY, $sformatf("random job commit, cause %0d", cause));
      if (resp == OKAY) begin
        jobs.push_back(d);
        tags.push_back(tag);
      end
    end
    for (int sym = 0; sym < 14; sym++) models.symbol(first_slot + s, sym, $urandom_range(6, 20));
    // jobs of finished slots retire before their tags are reused
    wait_cycles(200);
    foreach (jobs[i]) begin
      if (jobs[i][0][31:16] == first_slot + s) begin
        int drops = 0;
        for (int sym = 0; sym < 14; sym++)
        if (models.dropped.exists((first_slot + s) * 16 + sym)) drops |= 1 << sym;
        wait_queue_empty();
        check_job(
            tags[i], jobs[i],
            (jobs[i][0][2:0] == 3 && (drops & (15 << jobs[i][1][3:0])) != 0) ? O_FAILED : O_DONE,
            $sformatf("random job slot %0d tag %0d", first_slot + s, tags[i]), drops);
      end
    end
    models.ls_log.delete();
    models.eq_log.delete();
    models.eq_open.delete();
    models.ssb_log.delete();
    models.records.delete();
  end
  models.meas_ready_pct = 100;
  models.ls_latency = 20;
  models.eq_latency = 30;
  vif.tl_running = 0;
endtask

// job records wait for a short m_meas stall and are dropped after a long or slow one
task automatic t_meas_holdoff();
  int tag;
  int received;
  int served;
  bit [31:0] value;
  reset();
  vif.tl_running = 1;

  // a stall under the limit loses nothing
  models.meas_ready_pct = 0;
  for (int k = 0; k < 12; k++) commit_ok(Desc::trs(120, 1 << k), tag, "trs under a short stall");
  models.slot_run(120, 0, 13, 6);
  wait_cycles(1500);
  bus.rd(R_QUEUE, value);
  score.check(value[4:0] != 0, "job records wait while m_meas is held off under the limit");
  models.meas_ready_pct = 100;
  wait_queue_empty();
  wait_cycles(100);
  received = 0;
  foreach (models.records[i]) if (models.records[i].words[0][7:0] == 8'h01) received++;
  score.check(received == 12, $sformatf("%0d job records after a short stall, expected 12",
                                        received));
  expect_read(R_CNT_MEAS_DROP, 0, "nothing dropped under the limit");

  // a stall past the limit drops whole records and the queue keeps serving
  bus.wr(R_MEAS_LIMIT, 300);
  models.records.delete();
  models.meas_ready_pct = 0;
  served = 0;
  for (int s = 121; s <= 123; s++) begin
    // tags come round again in every slot, and the unit stand-ins match work by tag
    models.ls_log.delete();
    for (int k = 0; k < 8; k++) commit_ok(Desc::trs(s, 1 << k), tag, "trs under a long stall");
    models.slot_run(s, 0, 13, 6);
    wait_queue_empty();
    served += models.ls_log.size();
  end
  score.check(served == 24, $sformatf("%0d ls items, expected 24", served));
  models.meas_ready_pct = 100;
  wait_cycles(200);
  received = 0;
  foreach (models.records[i]) begin
    score.check(models.records[i].words.size() == models.records[i].words[0][11:8],
                "record leaves whole");
    if (models.records[i].words[0][7:0] == 8'h01) received++;
  end
  score.check(received > 0 && received < 24, $sformatf("%0d job records kept", received));
  expect_read(R_CNT_MEAS_DROP, 24 - received, "dropped records counted");
  expect_read(R_ERR_STATUS, 1 << 5, "meas drop status", 1 << 5);

  // a slow sink that is ready now and then does not keep job records waiting past the limit
  bus.wr(R_MEAS_LIMIT, 300);
  bus.wr(R_CNT_MEAS_DROP, 0);
  models.records.delete();
  models.meas_ready_pct = 1;
  served = 0;
  for (int s = 124; s <= 126; s++) begin
    models.ls_log.delete();
    for (int k = 0; k < 12; k++) commit_ok(Desc::trs(s, 1 << k), tag, "trs with a slow sink");
    models.slot_run(s, 0, 13, 6);
    wait_cycles(1000);
    bus.rd(R_QUEUE, value);
    score.check(value[4:0] == 0, $sformatf("%0d jobs still wait with a slow sink", value[4:0]));
    served += models.ls_log.size();
  end
  score.check(served == 36, $sformatf("%0d ls items with a slow sink, expected 36", served));
  models.meas_ready_pct = 100;
  wait_cycles(200);
  received = 0;
  foreach (models.records[i]) begin
    score.check(models.records[i].words.size() == models.records[i].words[0][11:8],
                "record leaves whole with a slow sink");
    if (models.records[i].words[0][7:0] == 8'h01) received++;
  end
  score.check(received > 0 && received < 36, $sformatf("%0d job records kept with a slow sink",
                                                       received));
  expect_read(R_CNT_MEAS_DROP, 36 - received, "dropped records counted with a slow sink");
  vif.tl_running = 0;
endtask

// placements taken by fi_ctrl, with the epoch that fi_loops would step to
int place_seen;
bit [31:0] place_last_index;
bit [3:0] place_last_sym;
bit [15:0] place_last_slot;
bit [1:0] place_last_epoch;
int place_last_cycle;
bit place_watch;

task automatic place_monitor();
  while (place_watch) begin
    @(negedge vif.aclk);
    if (vif.aresetn && vif.place_valid) begin
      place_seen++;
      place_last_index = vif.place_index;
      place_last_sym   = vif.place_sym;
      place_last_slot  = vif.place_slot;
      place_last_epoch = vif.place_epoch;
      place_last_cycle = vif.cycle;
      models.epoch = vif.place_epoch;
      models.page_epoch = vif.place_epoch;
    end
  end
endtask

task automatic place(bit [31:0] index, int slot, int sym);
  bus.wr(R_PLACE_INDEX, index);
  bus.wr(R_PLACE_POS, (slot << 16) | sym);
  bus.wr(R_PLACE_CMD, 1);
endtask

task automatic expect_placed(int count, bit [31:0] index, int slot, int sym, int epoch, string what);
  score.check(place_seen == count, $sformatf("%s: %0d placements taken, expected %0d", what,
                                             place_seen, count));
  score.check(place_last_index == index && place_last_slot == slot && place_last_sym == sym,
              $sformatf("%s: placed at %0h slot %0d symbol %0d", what, place_last_index,
                        place_last_slot, place_last_sym));
  score.check(place_last_epoch == epoch, $sformatf("%s: epoch %0d, expected %0d", what,
                                                   place_last_epoch, epoch));
endtask

// the estimate of an announced event, so that only its page stays in the block
task automatic estimate(int slot, int sym, int epoch);
  @(negedge vif.aclk);
  vif.est_valid = 1;
  vif.est = 0;
  vif.est[`FI_EST_SYM_LSB+:4] = sym;
  vif.est[`FI_EST_SLOT_LSB+:16] = slot;
  vif.est[`FI_EST_EPOCH_LSB+:2] = epoch;
  @(negedge vif.aclk);
  vif.est_valid = 0;
  vif.est = 0;
endtask

// a pilot cfo and first-path timing of one epoch on the pilot ports
task automatic pilot_inputs(int epoch);
  @(negedge vif.aclk);
  vif.pil_cfo_valid = 1;
  vif.fpt_valid = 1;
  vif.pil_epoch = epoch;
  @(negedge vif.aclk);
  vif.pil_cfo_valid = 0;
  vif.fpt_valid = 0;
  vif.pil_epoch = 0;
endtask

// fi_loops reports a first-path timing of the first placement long after its arrival, so the
// fifth placement waits for the report and not for a quiet time
task automatic t_place_loops_held();
  reset();
  place_seen = 0;
  place_watch = 1;
  vif.tl_running = 1;
  fork
    place_monitor();
  join_none

  place(32'h100, 2, 0);
  wait_cycles(4);
  expect_placed(1, 32'h100, 2, 0, 1, "first placement");

  // the report follows the ports by one cycle
  fork
    pilot_inputs(1);
    begin
      @(negedge vif.aclk);
      @(negedge vif.aclk);
      vif.loops_held = 4'b0010;
    end
  join

  place(32'h200, 3, 0);
  wait_cycles(20);
  expect_placed(2, 32'h200, 3, 0, 2, "second placement");
  place(32'h300, 4, 0);
  wait_cycles(20);
  expect_placed(3, 32'h300, 4, 0, 3, "third placement");
  place(32'h400, 5, 0);
  wait_cycles(20);
  expect_placed(4, 32'h400, 5, 0, 0, "fourth placement");

  // no port activity for more than 256 cycles while the input stays in fi_loops
  wait_cycles(400);
  place(32'h500, 6, 3);
  wait_cycles(1000);
  score.check(place_seen == 4, "placement held while fi_loops reports an input of its epoch");
  expect_read(R_TL_POS, 1 << 5, "placement pending on the fi_loops report", 1 << 5);

  // other epochs in the report do not hold it
  vif.loops_held = 4'b1111;
  wait_cycles(20);
  score.check(place_seen == 4, "placement still held with every epoch reported");
  vif.loops_held = 4'b1101;
  wait_cycles(20);
  expect_placed(5, 32'h500, 6, 3, 1, "placement once fi_loops has served the input");
  expect_read(R_TL_POS, 0, "nothing pending after the report clears", 1 << 5);

  vif.loops_held = 0;
  place_watch = 0;
  bus.wr(R_CTRL, 1);
  wait_cycles(30);
  models.epoch = 0;
  models.page_epoch = 0;
  vif.tl_running = 0;
endtask

// a page of the first placement keeps its reader across four more placements
task automatic t_place_hold();
  int tag_hold;
  int page;
  int stuck;
  reset();
  place_seen = 0;
  place_watch = 1;
  vif.tl_running = 1;
  fork
    place_monitor();
  join_none

  place(32'h100, 2, 0);
  wait_cycles(4);
  expect_placed(1, 32'h100, 2, 0, 1, "first placement");
  commit_ok(Desc::hold(2, 14'h0002), tag_hold, "hold on symbol 1");
  models.announce(2, 1);
  estimate(2, 1, 1);
  wait_cycles(6);
  models.start_symbol(2, 1, page);
  wait_cycles(6);
  models.write_page(page);

  // an event of the second placement that fi_fft never finishes
  place(32'h200, 3, 0);
  wait_cycles(20);
  expect_placed(2, 32'h200, 3, 0, 2, "second placement");
  models.announce(3, 0);
  estimate(3, 0, 2);
  place(32'h300, 4, 0);
  wait_cycles(20);
  expect_placed(3, 32'h300, 4, 0, 3, "third placement");
  place(32'h400, 5, 0);
  wait_cycles(20);
  expect_placed(4, 32'h400, 5, 0, 0, "fourth placement");
  wait_cycles(300);

  // the fifth would reuse the epoch of the held page
  place(32'h500, 6, 3);
  wait_cycles(300);
  score.check(place_seen == 4, "placement held while a page of its epoch has a reader");
  expect_read(R_TL_POS, 1 << 5, "placement pending", 1 << 5);
  place(32'h600, 7, 4);
  wait_cycles(50);
  score.check(place_seen == 4, "a second request still held");
  bus.wr(R_HOLD_RELEASE, tag_hold);
  wait_cycles(20);
  expect_placed(5, 32'h600, 7, 4, 1, "placement after the release, latest request");
  expect_read(R_TL_POS, 0, "nothing pending after the release", 1 << 5);
  wait_cycles(50);
  score.check(place_seen == 5, "one placement for two requests");

  // the sixth waits for the event of the second placement, and a flush clears it
  place(32'h700, 8, 0);
  wait_cycles(300);
  score.check(place_seen == 5, "placement held while an event of its epoch is in fi_fft");
  expect_read(R_TL_POS, 1 << 5, "second placement pending", 1 << 5);
  bus.wr(R_CTRL, 1);
  wait_cycles(40);
  expect_read(R_TL_POS, 0, "flush clears the pending placement", 1 << 5);
  score.check(place_seen == 5, "no placement from a flushed request");

  // after the flush a request is taken at once with the first epoch
  place(32'h800, 9, 0);
  wait_cycles(4);
  expect_placed(6, 32'h800, 9, 0, 1, "placement after the flush");
  stuck = place_last_cycle;
  place(32'h900, 10, 0);
  wait_cycles(30);
  expect_placed(7, 32'h900, 10, 0, 2, "next placement");
  score.check(place_last_cycle - stuck >= 16, $sformatf("placements %0d cycles apart",
                                                         place_last_cycle - stuck));
  place_watch = 0;
  bus.wr(R_CTRL, 1);
  wait_cycles(30);
  models.epoch = 0;
  models.page_epoch = 0;
  vif.tl_running = 0;
endtask

// the page drop of an announced event, which ends it in fi_fft
task automatic page_drop(int slot, int sym, int epoch);
  @(negedge vif.aclk);
  vif.page_drop_valid = 1;
  vif.page_drop_slot  = slot;
  vif.page_drop_sym   = sym;
  vif.page_drop_epoch = epoch;
  @(negedge vif.aclk);
  vif.page_drop_valid = 0;
endtask

task automatic t_event_held();
  reset();
  place_seen = 0;
  place_watch = 1;
  vif.tl_running = 1;
  fork
    place_monitor();
  join_none

  place(32'h100, 2, 0);
  wait_cycles(4);
  expect_placed(1, 32'h100, 2, 0, 1, "first placement");
  models.announce(2, 1);
  wait_cycles(2);

  place(32'h200, 3, 0);
  wait_cycles(20);
  expect_placed(2, 32'h200, 3, 0, 2, "second placement");
  place(32'h300, 4, 0);
  wait_cycles(20);
  expect_placed(3, 32'h300, 4, 0, 3, "third placement");
  place(32'h400, 5, 0);
  wait_cycles(20);
  expect_placed(4, 32'h400, 5, 0, 0, "fourth placement");

  // the fifth reuses the epoch of the event, which fi_fft and fi_cpml still hold
  place(32'h500, 6, 0);
  wait_cycles(300);
  score.check(place_seen == 4, "placement held while fi_fft and fi_cpml hold an event of its epoch");
  expect_read(R_TL_POS, 1 << 5, "placement pending", 1 << 5);

  estimate(2, 1, 1);
  wait_cycles(300);
  score.check(place_seen == 4, "placement held while fi_fft holds an event of its epoch");

  page_drop(2, 1, 1);
  wait_cycles(20);
  expect_placed(5, 32'h500, 6, 0, 1, "placement taken once the event is dropped");
  expect_read(R_TL_POS, 0, "nothing pending after the page drop", 1 << 5);

  place_watch = 0;
  bus.wr(R_CTRL, 1);
  wait_cycles(30);
  models.epoch = 0;
  models.page_epoch = 0;
  vif.tl_running = 0;
endtask

// a placement is refused from 16 N behind sv_index on, N the smaller of the active and an armed
// size, and a refusal changes neither the epoch copy nor anything counted
task automatic t_place_past();
  bit [31:0] now = 32'h8000_1000;
  bit [31:0] far = 32'h7fff_ffff;
  int records_before;
  reset();
  place_seen  = 0;
  place_watch = 1;
  fork
    place_monitor();
  join_none

  // 4096 points out of reset, so 16 N is 65,536 samples
  vif.sv_index = now;
  place(now - 65535, 2, 0);
  wait_cycles(20);
  expect_placed(1, now - 65535, 2, 0, 1, "16 N - 1 behind");
  expect_read(R_ERR_STATUS, 0, "no error for 16 N - 1 behind");

  records_before = models.records.size();
  place(now - 65536, 3, 0);
  wait_cycles(20);
  score.check(place_seen == 1, "16 N behind refused");
  expect_read(R_ERR_STATUS, 1 << 11, "PLACE_PAST after the refusal");
  expect_read(R_TL_POS, 0, "nothing pending after the refusal", 1 << 5);
  score.check(!vif.irq_error, "no irq_error without its enable");
  bus.wr(R_ERR_ENABLE, 1 << 11);
  wait_cycles(2);
  score.check(vif.irq_error, "irq_error with the PLACE_PAST enable");
  bus.wr(R_ERR_STATUS, 1 << 11);
  wait_cycles(2);
  score.check(!vif.irq_error, "irq_error falls with the status");
  for (int i = 0; i < 5; i++)
    expect_read(R_CNT_MEAS_DROP + 4 * i, 0, $sformatf("counter %0d after the refusal", i));
  score.check(models.records.size() == records_before, "no record for the refusal");

  // the limits of the signed difference
  place(now - far, 4, 0);
  wait_cycles(20);
  score.check(place_seen == 1, "2^31 - 1 behind refused");
  expect_read(R_ERR_STATUS, 1 << 11, "PLACE_PAST for 2^31 - 1 behind");
  score.check(vif.irq_error, "irq_error from a refusal with the enable set");
  bus.wr(R_ERR_STATUS, 1 << 11);
  place(now + far, 5, 0);
  wait_cycles(20);
  expect_placed(2, now + far, 5, 0, 2, "2^31 - 1 ahead, epoch copy unchanged by the refusals");
  place(now + far + 1, 6, 0);
  wait_cycles(20);
  expect_placed(3, now + far + 1, 6, 0, 3, "2^31 ahead");
  vif.sv_index = 32'h0000_8000;
  place(32'hffff_8000, 7, 0);
  wait_cycles(20);
  score.check(place_seen == 3, "16 N behind across the wrap of the index refused");
  expect_read(R_ERR_STATUS, 1 << 11, "PLACE_PAST across the wrap");
  bus.wr(R_ERR_STATUS, 1 << 11);

  // 256 points armed while 4096 are active
  vif.sv_index   = now;
  vif.tl_running = 1;
  bus.wr(R_SH_NUMER, 1 | (8 << 4) | (17 << 16));
  bus.wr(R_SH_ARM, 1);
  expect_read(R_SH_ARM, 1, "256 points armed");
  place(now - 4096, 8, 0);
  wait_cycles(20);
  score.check(place_seen == 3, "16 x 256 behind refused with 256 points armed");
  expect_read(R_ERR_STATUS, 1 << 11, "PLACE_PAST with 256 points armed");
  bus.wr(R_ERR_STATUS, 1 << 11);
  place(now - 4095, 9, 0);
  wait_cycles(20);
  expect_placed(4, now - 4095, 9, 0, 0, "16 x 256 - 1 behind with 256 points armed");

  // 4096 points armed while 256 are active
  bus.wr(R_SH_ARM, 2);
  vif.tl_running = 0;
  bus.wr(R_SH_ARM, 1);
  expect_read(R_ACT_NUMER, 1 | (8 << 4) | (17 << 16), "256 points active");
  vif.tl_running = 1;
  bus.wr(R_SH_NUMER, 1 | (12 << 4) | (273 << 16));
  bus.wr(R_SH_ARM, 1);
  expect_read(R_SH_ARM, 1, "4096 points armed");
  place(now - 4096, 10, 0);
  wait_cycles(20);
  score.check(place_seen == 4, "16 x 256 behind refused with 4096 points armed");
  expect_read(R_ERR_STATUS, 1 << 11, "PLACE_PAST with 4096 points armed");
  bus.wr(R_ERR_STATUS, 1 << 11);
  place(now - 4095, 11, 0);
  wait_cycles(20);
  expect_placed(5, now - 4095, 11, 0, 1, "16 x 256 - 1 behind with 4096 points armed");

  // a request held for the epoch of an event, and 16 N behind when the hold ends
  reset();
  place_seen = 0;
  vif.tl_running = 1;
  vif.sv_index = now;
  place(now + 32'h100, 2, 0);
  wait_cycles(4);
  expect_placed(1, now + 32'h100, 2, 0, 1, "first placement");
  models.announce(2, 1);
  wait_cycles(2);
  place(now + 32'h200, 3, 0);
  wait_cycles(20);
  place(now + 32'h300, 4, 0);
  wait_cycles(20);
  place(now + 32'h400, 5, 0);
  wait_cycles(20);
  expect_placed(4, now + 32'h400, 5, 0, 0, "fourth placement");
  place(now - 65535, 6, 0);
  wait_cycles(100);
  score.check(place_seen == 4, "request held while its epoch has an event");
  expect_read(R_TL_POS, 1 << 5, "request pending in the hold", 1 << 5);
  vif.sv_index = now + 1;
  estimate(2, 1, 1);
  page_drop(2, 1, 1);
  wait_cycles(20);
  score.check(place_seen == 4, "held request refused at the end of the hold");
  expect_read(R_ERR_STATUS, 1 << 11, "PLACE_PAST after the hold", 1 << 11);
  expect_read(R_TL_POS, 0, "nothing pending after the refusal", 1 << 5);
  place(now + 32'h500, 7, 0);
  wait_cycles(20);
  expect_placed(5, now + 32'h500, 7, 0, 1, "next placement takes the epoch of the refused one");

  place_watch = 0;
  bus.wr(R_CTRL, 1);
  wait_cycles(30);
  models.epoch = 0;
  models.page_epoch = 0;
  vif.tl_running = 0;
  vif.sv_index = 0;
endtask
