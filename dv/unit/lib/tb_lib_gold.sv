module tb_lib_gold;
  import lib_tb_pkg::*;

  localparam int NRANDOM = 40;
  localparam int SETUP_CYCLES = 17;

  logic        aclk = 1'b0;
  logic        aresetn;
  logic        load_valid;
  logic        load_ready;
  logic [30:0] load_cinit;
  logic [15:0] load_offset;
  logic        busy;
  logic        step;
  logic [ 1:0] out_bits;
  logic        out_valid;
  int          cycles = 0;

  always #1 aclk = ~aclk;

  fi_gold u_dut (
      .aclk       (aclk),
      .aresetn    (aresetn),
      .load_valid (load_valid),
      .load_ready (load_ready),
      .load_cinit (load_cinit),
      .load_offset(load_offset),
      .busy       (busy),
      .step       (step),
      .out_bits   (out_bits),
      .out_valid  (out_valid)
  );

  // watchdog
  always @(posedge aclk) begin
    cycles <= cycles + 1;
    if (cycles > 100000) begin
      $display("TEST tb_lib_gold FAIL (watchdog)");
      $fatal(1, "watchdog");
    end
  end

  Rng rng;
  int errors;
  int checks;
  int expected[$];

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("gold: %s at %0t", what, $time);
  endtask

  // results are compared as they appear, one cycle after their step
  always @(posedge aclk) begin
    if (out_valid && aresetn) begin
      checks++;
      if (expected.size() == 0) fail("output without step");
      else begin
        int want;
        want = expected.pop_front();
        if (int'(out_bits) != want) fail($sformatf("pair %0d, expected %0d", out_bits, want));
      end
    end
  end

  task automatic load(int cinit, int offset);
    int setup;
    load_valid  <= 1'b1;
    load_cinit  <= 31'(cinit);
    load_offset <= 16'(offset);
    do @(posedge aclk); while (!load_ready);
    load_valid <= 1'b0;
    setup = 0;
    @(posedge aclk);
    while (busy) begin
      setup++;
      @(posedge aclk);
    end
    checks++;
    if (setup != SETUP_CYCLES) fail($sformatf("setup took %0d cycles", setup));
  endtask

  // steps with random gaps; each step's pair is queued for the checker
  task automatic run(int npairs, ref int pairs[$], input int gap_percent);
    for (int m = 0; m < npairs; m++) begin
      while (rng.chance(
          gap_percent
      )) begin
        step <= 1'b0;
        @(posedge aclk);
      end
      step <= 1'b1;
      expected.push_back(pairs[m]);
      @(posedge aclk);
    end
    step <= 1'b0;
    @(posedge aclk);
    @(posedge aclk);
  endtask

  task automatic reference(int cinit, int offset, int npairs, ref int pairs[$]);
    pairs.delete();
    ref_gold_prepare(cinit, offset, npairs);
    for (int m = 0; m < npairs; m++) pairs.push_back(ref_gold_pair(m));
  endtask

  int errors_before;
  int checks_before;

  initial begin
    int handle;
    int pairs[$];
    int from_file[$];
    int ncase;
    string path;

    rng = new(61);
    errors = 0;
    checks = 0;
    aresetn = 1'b0;
    load_valid = 1'b0;
    load_cinit = '0;
    load_offset = '0;
    step = 1'b0;
    repeat (3) @(posedge aclk);
    aresetn <= 1'b1;

    // cases from py3gpp, also checked against the bit-serial model
    errors_before = errors;
    checks_before = checks;
    if (!$value$plusargs("gold_cases=%s", path)) path = "dv/tests/cases/lib/gold_py3gpp.txt";
    handle = $fopen(path, "r");
    ncase  = 0;
    if (handle == 0) fail($sformatf("cannot open %s", path));
    else begin
      int cinit;
      int offset;
      int npairs;
      string bits;
      while ($fscanf(
          handle, "%h %d %d %s", cinit, offset, npairs, bits
      ) == 4) begin
        from_file.delete();
        for (int m = 0; m < npairs; m++)
        from_file.push_back((bits[2*m] == "1" ? 1 : 0) | (bits[2*m+1] == "1" ? 2 : 0));
        reference(cinit, offset, npairs, pairs);
        checks++;
        if (pairs != from_file)
          fail($sformatf("bit-serial model differs from py3gpp, c_init %h", cinit));
        load(cinit, offset);
        run(npairs, from_file, 30);
        ncase++;
      end
      $fclose(handle);
    end
    if (ncase < 10) fail($sformatf("only %0d py3gpp cases read", ncase));
    report("gold_py3gpp", errors - errors_before, checks - checks_before);

    // random c_init and offsets against the bit-serial model, with a load
    // in mid-stream now and then
    errors_before = errors;
    checks_before = checks;
    for (int n = 0; n < NRANDOM; n++) begin
      int cinit;
      int offset;
      cinit = int'(rng.next() & 32'h7fff_ffff);
      case (rng.below(
          4
      ))
        0: offset = rng.below(16);
        1: offset = 65535 - rng.below(16);
        default: offset = rng.below(65536);
      endcase
      reference(cinit, offset, 64, pairs);
      load(cinit, offset);
      run(rng.chance(30) ? 20 : 64, pairs, 20);
    end
    report("gold_random", errors - errors_before, checks - checks_before);

    // reset during setup, then a load offered in the first cycle after it
    errors_before = errors;
    checks_before = checks;
    load_valid  <= 1'b1;
    load_cinit  <= 31'h2A5A_1234;
    load_offset <= 16'd777;
    @(posedge aclk);
    load_valid <= 1'b0;
    repeat (5) @(posedge aclk);
    aresetn <= 1'b0;
    @(posedge aclk);
    @(posedge aclk);
    checks++;
    if (load_ready || busy || out_valid) fail("port open during reset");
    aresetn <= 1'b1;
    expected.delete();
    reference(31'h0123_4567, 4321, 64, pairs);
    load(31'h0123_4567, 4321);
    run(64, pairs, 10);
    report("gold_reset", errors - errors_before, checks - checks_before);

    checks++;
    if (expected.size() != 0) fail($sformatf("%0d pairs never appeared", expected.size()));
    $display("DONE tb_lib_gold");
    $finish;
  end

endmodule
