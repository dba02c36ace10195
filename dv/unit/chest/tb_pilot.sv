`timescale 1ns / 1ps

`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module tb_pilot;

  localparam int WATCHDOG = 200000;
  localparam int NC = 1600;

  logic aclk = 1'b0;
  logic aresetn = 1'b0;
  logic flush = 1'b0;

  always #1.389 aclk = !aclk;

  logic                     setup_valid;
  logic                     setup_ready;
  logic [3*`FI_CINIT_W-1:0] setup_cinit;
  logic [             15:0] setup_start;
  logic [             15:0] setup_pattern;
  logic [             23:0] setup_ports;
  logic [     `FI_SC_W-1:0] setup_nsc;
  logic                     pil_valid;
  logic                     pil_ready;
  logic [    `FI_PIL_W-1:0] pil_data;

  fi_pilot u_pilot (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .flush        (flush),
      .setup_valid  (setup_valid),
      .setup_ready  (setup_ready),
      .setup_cinit  (setup_cinit),
      .setup_start  (setup_start),
      .setup_pattern(setup_pattern),
      .setup_ports  (setup_ports),
      .setup_nsc    (setup_nsc),
      .pil_valid    (pil_valid),
      .pil_ready    (pil_ready),
      .pil_data     (pil_data)
  );

  // one RS symbol or pair as the testbench sends it
  typedef struct {
    logic [15:0] pattern;
    logic [23:0] ports;
    int unsigned start;
    int unsigned nsc;
    logic [30:0] cinit[2][3];
  } job_t;

  // bit pairs c(2m), c(2m+1) for m = start .. start + count - 1
  function automatic void gold_pairs(input logic [30:0] cinit, input int unsigned start,
                                     input int unsigned count, ref logic [1:0] pairs[$]);
    int unsigned total = NC + 2 * (start + count) + 31;
    bit x1[] = new[total];
    bit x2[] = new[total];
    pairs.delete();
    x1[0] = 1;
    for (int i = 1; i < 31; i++) x1[i] = 0;
    for (int i = 0; i < 31; i++) x2[i] = cinit[i];
    for (int n = 0; n + 31 < total; n++) begin
      x1[n+31] = x1[n+3] ^ x1[n];
      x2[n+31] = x2[n+3] ^ x2[n+2] ^ x2[n+1] ^ x2[n];
    end
    for (int m = start; m < start + count; m++) begin
      pairs.push_back({x1[NC+2*m+1] ^ x2[NC+2*m+1], x1[NC+2*m] ^ x2[NC+2*m]});
    end
  endfunction

  // expected elements of one job
  function automatic void expect_job(job_t job, ref logic [`FI_PIL_W-1:0] stream[$],
                                     ref logic [`FI_PIL_W-1:0] care[$]);
    int spacing = job.pattern[`FI_PW_SPACING_LSB+:3];
    int offset = job.pattern[`FI_PW_OFFSET_LSB+:3];
    int gstep = job.pattern[`FI_PW_GSTEP_LSB+:2];
    int ngroup = job.pattern[`FI_PW_NGROUP_LSB+:2];
    bit pair = job.pattern[`FI_PW_PAIR];
    bit dbl = job.pattern[`FI_PW_DOUBLE];
    bit unit_pair = pair || job.pattern[`FI_PW_FCC];
    logic [1:0] bits[2][3][$];
    int taken[3] = '{0, 0, 0};
    stream.delete();
    care.delete();
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < 3; g++) gold_pairs(job.cinit[s][g], job.start, job.nsc, bits[s][g]);
    end
    for (int i = 0; i < job.nsc; i++) begin
      logic [`FI_PIL_W-1:0] e = '0;
      logic [`FI_PIL_W-1:0] m = '1;
      int phase = i % spacing;
      int group = -1;
      for (int g = ngroup - 1; g >= 0; g--) begin
        int first = offset + g * gstep;
        if (phase == first || (pair && phase == first + 1)) group = g;
      end
      e[`FI_PIL_LAST] = (i == job.nsc - 1);
      e[`FI_PIL_GROUP_LSB+:2] = 2'd2;
      if (group >= 0) begin
        logic kprime = unit_pair && ((job.start + taken[group]) % 2 == 1);
        e[`FI_PIL_PILOT] = 1'b1;
        e[`FI_PIL_GROUP_LSB+:2] = 2'(group);
        e[`FI_PIL_QPSK_LSB+:2] = bits[0][group][taken[group]];
        e[`FI_PIL_QPSK1_LSB+:2] = bits[dbl][group][taken[group]];
        e[`FI_PIL_KPRIME] = kprime;
        for (int l = 0; l < 4; l++) begin
          e[`FI_PIL_NEG0_LSB+l] = job.ports[`FI_D_LMAP_LSB+4*l+2] && kprime;
          e[`FI_PIL_NEG1_LSB+l] = (job.ports[`FI_D_LMAP_LSB+4*l+2] && kprime) ^
              job.ports[`FI_D_LMAP_LSB+4*l+3];
        end
        taken[group]++;
      end else begin
        // a subcarrier of no group shows group 2's bits unstepped; only its position fields
        // are compared
        m[`FI_PIL_KPRIME] = 1'b0;
        m[`FI_PIL_QPSK_LSB+:2] = 2'b00;
        m[`FI_PIL_QPSK1_LSB+:2] = 2'b00;
        m[`FI_PIL_NEG0_LSB+:4] = 4'b0000;
        m[`FI_PIL_NEG1_LSB+:4] = 4'b0000;
      end
      stream.push_back(e);
      care.push_back(m);
    end
  endfunction

  function automatic job_t make_job(bit dmrs_type2, bit dbl, int start, int prbs);
    job_t job;
    int spacing = dmrs_type2 ? 6 : 2;
    job.pattern = 16'(dmrs_type2) | 16'(spacing << 1) | 16'((dmrs_type2 ? 2 : 1) << 7) |
        16'((dmrs_type2 ? 3 : 2) << 9) | 16'(dbl << 11) | 16'(1 << 12);
    job.ports = 24'd4;
    for (int l = 0; l < 4; l++) begin
      job.ports[`FI_D_LMAP_LSB+4*l+:4] = {1'(dbl && l >= 2), 1'(l % 2), 2'(l / 2 % 3)};
    end
    job.start = start;
    job.nsc = 12 * prbs;
    for (int s = 0; s < 2; s++) begin
      for (int g = 0; g < 3; g++) job.cinit[s][g] = 31'($urandom);
    end
    if (!dbl) job.cinit[1] = job.cinit[0];
    return job;
  endfunction

  job_t jobs[$];
  int sent = 0;
  int errors = 0;
  int checked = 0;

  // setups back to back; a pair sends the second symbol's c_init in its second setup
  initial begin
    int gap;
    setup_valid = 1'b0;
    pil_ready   = 1'b0;
    repeat (5) @(posedge aclk);
    aresetn <= 1'b1;
    @(posedge aclk);
    foreach (jobs[j]) begin
      for (int part = 0; part <= int'(jobs[j].pattern[`FI_PW_DOUBLE]); part++) begin
        setup_valid   <= 1'b1;
        setup_cinit   <= {jobs[j].cinit[part][2], jobs[j].cinit[part][1], jobs[j].cinit[part][0]};
        setup_start   <= 16'(jobs[j].start);
        setup_pattern <= jobs[j].pattern;
        setup_ports   <= jobs[j].ports;
        setup_nsc     <= 12'(jobs[j].nsc);
        do @(posedge aclk); while (!(setup_valid && setup_ready));
        gap = $urandom_range(2);
        if (gap != 0) begin
          setup_valid <= 1'b0;
          repeat (gap) @(posedge aclk);
        end
      end
      sent++;
    end
    setup_valid <= 1'b0;
  end

  always @(posedge aclk) pil_ready <= aresetn && ($urandom_range(3) != 0);

  // element checks
  logic [`FI_PIL_W-1:0] expected[$];
  logic [`FI_PIL_W-1:0] care[$];
  int job_index = 0;

  always @(posedge aclk) begin
    if (aresetn && pil_valid && pil_ready) begin
      if (expected.size() == 0) begin
        if (job_index < jobs.size()) expect_job(jobs[job_index++], expected, care);
      end
      if (expected.size() == 0) begin
        errors++;
        $display("  error: element beyond the last job");
      end else begin
        logic [`FI_PIL_W-1:0] e;
        logic [`FI_PIL_W-1:0] m;
        e = expected.pop_front();
        m = care.pop_front();
        if ((pil_data & m) !== (e & m)) begin
          errors++;
          if (errors <= 8)
            $display("  error: job %0d element %0d got %h expected %h mask %h", job_index - 1,
                     checked, pil_data, e, m);
        end
        checked++;
      end
    end
  end

  initial begin
    int waited = 0;
    int total = 0;
    jobs.push_back(make_job(0, 0, 60, 4));
    jobs.push_back(make_job(0, 1, 61, 5));
    jobs.push_back(make_job(1, 1, 40000, 3));
    jobs.push_back(make_job(1, 0, 7, 2));
    jobs.push_back(make_job(0, 1, 0, 1));
    jobs.push_back(make_job(1, 1, 65530, 2));
    jobs.push_back(make_job(0, 0, 13, 3));
    foreach (jobs[j]) total += jobs[j].nsc;
    while (checked < total && waited < WATCHDOG) begin
      @(posedge aclk);
      waited++;
    end
    repeat (20) @(posedge aclk);
    if (waited >= WATCHDOG) begin
      errors++;
      $display("  error: watchdog, %0d of %0d elements", checked, total);
    end
    if (pil_valid) begin
      errors++;
      $display("  error: elements after the last job");
    end
    $display("TEST pilot_banks %s (%0d elements, %0d errors)", errors == 0 ? "PASS" : "FAIL",
             checked, errors);
    $finish;
  end

endmodule

bind fi_pilot fi_pilot_sva u_pilot_sva (.*);
