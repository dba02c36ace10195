module lib_cmul_case #(
    parameter int          A_W   = 16,
    parameter int          B_W   = 16,
    parameter int          OUT_W = 16,
    parameter int          SHIFT = 15,
    parameter int unsigned SEED  = 1,
    parameter string       NAME  = "cmul"
) (
    input  logic aclk,
    output logic done
);
  import lib_tb_pkg::*;

  localparam int NCYCLE = 20000;
  localparam int RESET_AT = 12000;

  logic                    aresetn;
  logic                    in_valid;
  logic signed [  A_W-1:0] a_re;
  logic signed [  A_W-1:0] a_im;
  logic signed [  B_W-1:0] b_re;
  logic signed [  B_W-1:0] b_im;
  logic                    conj_b;
  logic                    out_valid;
  logic signed [OUT_W-1:0] p_re;
  logic signed [OUT_W-1:0] p_im;

  fi_cmul #(
      .A_W  (A_W),
      .B_W  (B_W),
      .OUT_W(OUT_W),
      .SHIFT(SHIFT)
  ) u_dut (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .a_re     (a_re),
      .a_im     (a_im),
      .b_re     (b_re),
      .b_im     (b_im),
      .conj_b   (conj_b),
      .out_valid(out_valid),
      .p_re     (p_re),
      .p_im     (p_im)
  );

  Rng rng;
  int expected_re[$];
  int saturated;
  int expected_im[$];
  int errors;
  int checks;
  bit seen_reset;

  function automatic int pick(int width);
    int value;
    case (rng.below(
        8
    ))
      0: value = -(1 << (width - 1));
      1: value = (1 << (width - 1)) - 1;
      2: value = int'(rng.below(3)) - 1;
      default: value = int'(rng.next());
    endcase
    // sign-extend from width bits
    return (value <<< (32 - width)) >>> (32 - width);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%s: %s at %0t", NAME, what, $time);
  endtask

  initial begin
    rng = new(SEED);
    done = 1'b0;
    errors = 0;
    checks = 0;
    saturated = 0;
    seen_reset = 1'b0;
    aresetn = 1'b0;
    in_valid = 1'b0;
    {a_re, a_im, b_re, b_im, conj_b} = '0;

    for (int cycle = 0; cycle < NCYCLE; cycle++) begin
      @(posedge aclk);

      if (out_valid && seen_reset) begin
        checks++;
        if (expected_re.size() == 0) fail("result without input");
        else begin
          int want_re;
          int want_im;
          want_re = expected_re.pop_front();
          want_im = expected_im.pop_front();
          if (want_re == (1 << (OUT_W - 1)) - 1 || want_im == (1 << (OUT_W - 1)) - 1) saturated++;
          if (int'(p_re) != want_re || int'(p_im) != want_im)
            fail($sformatf("got (%0d, %0d), expected (%0d, %0d)", p_re, p_im, want_re, want_im));
        end
      end

      if (!aresetn) begin
        expected_re.delete();
        expected_im.delete();
        seen_reset = 1'b1;
      end else if (in_valid) begin
        int want_re;
        int want_im;
        ref_cmul(int'(a_re), int'(a_im), int'(b_re), int'(b_im), int'(conj_b), SHIFT, OUT_W,
                 want_re, want_im);
        expected_re.push_back(want_re);
        expected_im.push_back(want_im);
      end

      // reset in mid-traffic drops what is in flight
      aresetn <= !(cycle < 3 || (cycle >= RESET_AT && cycle < RESET_AT + 2));

      in_valid <= rng.chance(80);
      a_re <= A_W'(pick(A_W));
      a_im <= A_W'(pick(A_W));
      b_re <= B_W'(pick(B_W));
      b_im <= B_W'(pick(B_W));
      conj_b <= rng.chance(50);
    end

    if (saturated == 0) fail("no result reached the positive limit");
    if (expected_re.size() > 2) fail($sformatf("%0d results missing", expected_re.size()));
    report(NAME, errors, checks);
    done = 1'b1;
  end

endmodule

module lib_norm_case #(
    parameter int          W       = 32,
    parameter int          SHIFT_W = 5,
    parameter int unsigned SEED    = 1,
    parameter string       NAME    = "norm"
) (
    input  logic aclk,
    output logic done
);
  import lib_tb_pkg::*;

  localparam int NCYCLE = 20000;
  localparam int RESET_AT = 9000;

  logic                      aresetn;
  logic                      in_valid;
  logic signed [      W-1:0] in_data;
  logic                      out_valid;
  logic signed [      W-1:0] out_data;
  logic        [SHIFT_W-1:0] out_shift;

  fi_norm #(
      .W      (W),
      .SHIFT_W(SHIFT_W)
  ) u_dut (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_shift(out_shift)
  );

  Rng rng;
  longint expected_data[$];
  int expected_shift[$];
  int errors;
  int checks;
  bit seen_reset;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%s: %s at %0t", NAME, what, $time);
  endtask

  function automatic logic [W-1:0] pick();
    logic signed [63:0] value;
    case (rng.below(
        10
    ))
      0: value = 0;
      1: value = -1;
      2: value = -(64'sd1 <<< (W - 1));
      3: value = (64'sd1 <<< (W - 1)) - 1;
      4: value = 1;
      default: begin
        value = $signed({rng.next(), rng.next()});
        value = value >>> (64 - W + rng.below(W));
      end
    endcase
    return value[W-1:0];
  endfunction

  initial begin
    rng = new(SEED);
    done = 1'b0;
    errors = 0;
    checks = 0;
    seen_reset = 1'b0;
    aresetn = 1'b0;
    in_valid = 1'b0;
    in_data = '0;

    for (int cycle = 0; cycle < NCYCLE; cycle++) begin
      @(posedge aclk);

      if (out_valid && seen_reset) begin
        checks++;
        if (expected_data.size() == 0) fail("result without input");
        else begin
          longint want_data;
          int want_shift;
          want_data  = expected_data.pop_front();
          want_shift = expected_shift.pop_front();
          if (longint'(out_data) != want_data || int'(out_shift) != want_shift)
            fail($sformatf(
                 "got %h << %0d, expected %h << %0d", out_data, out_shift, want_data, want_shift));
        end
      end

      if (!aresetn) begin
        expected_data.delete();
        expected_shift.delete();
        seen_reset = 1'b1;
      end else if (in_valid) begin
        longint want_data;
        int want_shift;
        ref_norm(longint'(in_data), W, want_data, want_shift);
        expected_data.push_back(want_data);
        expected_shift.push_back(want_shift);
      end

      aresetn  <= !(cycle < 3 || (cycle >= RESET_AT && cycle < RESET_AT + 3));

      in_valid <= rng.chance(85);
      in_data  <= pick();
    end

    if (expected_data.size() > 3) fail($sformatf("%0d results missing", expected_data.size()));
    report(NAME, errors, checks);
    done = 1'b1;
  end

endmodule

module lib_recip_case #(
    parameter int    W     = 16,
    parameter real   BOUND = 1.0,
    parameter string NAME  = "recip"
) (
    input  logic aclk,
    output logic done
);
  import lib_tb_pkg::*;

  localparam int LATENCY = 5;
  localparam int NINPUT = 1 << (W - 1);

  logic         aresetn;
  logic         in_valid;
  logic [W-1:0] in_mant;
  logic         out_valid;
  logic [W-1:0] out_mant;

  fi_recip #(
      .W(W)
  ) u_dut (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .in_mant  (in_mant),
      .out_valid(out_valid),
      .out_mant (out_mant)
  );

  int inputs[$];
  int errors;
  int checks;
  bit seen_reset;
  real worst_low;
  real worst_high;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%s: %s at %0t", NAME, what, $time);
  endtask

  // every mantissa, one a cycle
  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    seen_reset = 1'b0;
    worst_low = 0.0;
    worst_high = 0.0;
    aresetn = 1'b0;
    in_valid = 1'b0;
    in_mant = '0;

    for (int cycle = 0; cycle < NINPUT + LATENCY + 8; cycle++) begin
      @(posedge aclk);

      if (out_valid && seen_reset) begin
        checks++;
        if (inputs.size() == 0) fail("result without input");
        else begin
          int  mant;
          real error;
          mant  = inputs.pop_front();
          error = real'(out_mant) - ref_recip(mant, W);
          if (error < worst_low) worst_low = error;
          if (error > worst_high) worst_high = error;
          if (error >= BOUND || error <= -BOUND)
            fail($sformatf("1/%h gave %h, error %f lsb", mant, out_mant, error));
          if (out_mant > (1 << (W - 1))) fail($sformatf("1/%h gave %h above one", mant, out_mant));
        end
      end

      if (!aresetn) begin
        inputs.delete();
        seen_reset = 1'b1;
      end else if (in_valid) inputs.push_back(int'(in_mant));

      aresetn  <= (cycle >= 3);
      in_valid <= (cycle >= 3) && (cycle - 3 < NINPUT);
      in_mant  <= W'((1 << (W - 1)) + cycle - 3);
    end

    if (inputs.size() != 0) fail($sformatf("%0d results missing", inputs.size()));
    $display("%s: error from %f to %f lsb over %0d mantissas", NAME, worst_low, worst_high, checks);
    report(NAME, errors, checks);
    done = 1'b1;
  end

endmodule

module tb_lib_arith;
  logic aclk = 1'b0;
  logic [6:0] done;
  int cycles = 0;

  always #1 aclk = ~aclk;

  lib_cmul_case #(
      .SEED(41),
      .NAME("cmul_16x16_q15")
  ) u_cmul0 (
      .aclk(aclk),
      .done(done[0])
  );

  lib_cmul_case #(
      .A_W  (18),
      .B_W  (12),
      .OUT_W(20),
      .SHIFT(10),
      .SEED (42),
      .NAME ("cmul_18x12_shift10")
  ) u_cmul1 (
      .aclk(aclk),
      .done(done[1])
  );

  lib_norm_case #(
      .SEED(43),
      .NAME("norm_32")
  ) u_norm0 (
      .aclk(aclk),
      .done(done[2])
  );

  lib_norm_case #(
      .W      (20),
      .SHIFT_W(5),
      .SEED   (44),
      .NAME   ("norm_20")
  ) u_norm1 (
      .aclk(aclk),
      .done(done[3])
  );

  lib_norm_case #(
      .W      (48),
      .SHIFT_W(6),
      .SEED   (45),
      .NAME   ("norm_48")
  ) u_norm2 (
      .aclk(aclk),
      .done(done[4])
  );

  lib_recip_case #(
      .W   (16),
      .NAME("recip_16")
  ) u_recip0 (
      .aclk(aclk),
      .done(done[5])
  );

  lib_recip_case #(
      .W   (18),
      .NAME("recip_18")
  ) u_recip1 (
      .aclk(aclk),
      .done(done[6])
  );

  // watchdog
  always @(posedge aclk) begin
    cycles <= cycles + 1;
    if (cycles > 200000) begin
      $display("TEST tb_lib_arith FAIL (watchdog)");
      $fatal(1, "watchdog");
    end
    if (&done) begin
      $display("DONE tb_lib_arith");
      $finish;
    end
  end

endmodule
