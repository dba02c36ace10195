module lib_cordic_case #(
    parameter int          W         = 18,
    parameter int          ITER      = 16,
    parameter int          ANGLE_W   = 16,
    parameter int          VECTORING = 0,
    parameter int unsigned SEED      = 1,
    parameter string       NAME      = "cordic"
) (
    input  logic aclk,
    output logic done
);
  import lib_tb_pkg::*;

  localparam int NCYCLE = 20000;
  localparam int RESET_AT = 11000;
  localparam real FULL = 2.0 ** (W - 1);
  localparam real TURN = 2.0 ** ANGLE_W;
  // angle left after the last micro-rotation, in radians
  localparam real RESIDUAL = 2.0 ** (1 - ITER);
  // rounding and truncation allowance in lsb
  localparam real SLACK = 1.5;

  logic                      aresetn;
  logic                      in_valid;
  logic signed [      W-1:0] x;
  logic signed [      W-1:0] y;
  logic        [ANGLE_W-1:0] angle;
  logic                      out_valid;
  logic        [      W-1:0] out_x;
  logic signed [      W-1:0] out_y;
  logic        [ANGLE_W-1:0] out_angle;

  fi_cordic #(
      .W        (W),
      .ITER     (ITER),
      .ANGLE_W  (ANGLE_W),
      .VECTORING(VECTORING)
  ) u_dut (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (in_valid),
      .x        (x),
      .y        (y),
      .angle    (angle),
      .out_valid(out_valid),
      .out_x    (out_x),
      .out_y    (out_y),
      .out_angle(out_angle)
  );

  typedef struct {
    real x;
    real y;
    int  angle;
  } sample_t;

  Rng rng;
  sample_t inputs[$];
  int errors;
  int checks;
  bit seen_reset;
  real worst_xy;
  real worst_angle;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $display("%s: %s at %0t", NAME, what, $time);
  endtask

  function automatic real magnitude_of(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic real clamp(real value, real low, real high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // signed difference of two angles in lsb, folded into half a turn
  function automatic real angle_error(real got, real want);
    real diff;
    diff = got - want;
    diff = diff - TURN * $floor(diff / TURN + 0.5);
    return diff;
  endfunction

  task automatic check(sample_t sample);
    real want_x;
    real want_y;
    real err_x;
    real err_y;
    real radius;
    real bound;
    radius = $sqrt(sample.x * sample.x + sample.y * sample.y);
    if (VECTORING == 0) begin
      ref_rotate(sample.x, sample.y, real'(sample.angle) / TURN, want_x, want_y);
      want_x = clamp(want_x, -FULL, FULL - 1.0);
      want_y = clamp(want_y, -FULL, FULL - 1.0);
      err_x  = real'($signed(out_x)) - want_x;
      err_y  = real'(out_y) - want_y;
      bound  = radius * RESIDUAL + SLACK;
      if (magnitude_of(err_x) > worst_xy) worst_xy = magnitude_of(err_x);
      if (magnitude_of(err_y) > worst_xy) worst_xy = magnitude_of(err_y);
      if (magnitude_of(err_x) > bound || magnitude_of(err_y) > bound)
        fail($sformatf(
             "rotate (%0.0f, %0.0f) by %0d: got (%0d, %0d), expected (%0.2f, %0.2f)",
             sample.x,
             sample.y,
             sample.angle,
             $signed(
                 out_x
             ),
             out_y,
             want_x,
             want_y
             ));
      if (out_angle != ANGLE_W'(sample.angle)) fail("angle not passed along");
    end else begin
      real magnitude;
      real turns;
      real err_angle;
      real angle_bound;
      ref_vector(sample.x, sample.y, magnitude, turns);
      err_x = real'(out_x) - magnitude;
      err_y = real'(out_y);
      // rounding of the result and of the arctangent table, plus the limit
      // that the guard bits set on a short vector
      angle_bound = TURN * (RESIDUAL + 2.0 ** (-4) / (radius + 1.0)) / (2.0 * 3.14159265358979) + 0.75;
      err_angle = angle_error(real'(out_angle), real'(sample.angle) + turns * TURN);
      if (magnitude_of(err_x) > worst_xy) worst_xy = magnitude_of(err_x);
      if (radius >= FULL / 16 && magnitude_of(err_angle) > worst_angle)
        worst_angle = magnitude_of(err_angle);
      if (magnitude_of(err_x) > SLACK)
        fail($sformatf(
             "magnitude of (%0.0f, %0.0f): got %0d, expected %0.2f",
             sample.x,
             sample.y,
             out_x,
             magnitude
             ));
      if (magnitude_of(err_y) > radius * RESIDUAL + SLACK)
        fail($sformatf("residual y of (%0.0f, %0.0f): %0d", sample.x, sample.y, out_y));
      if (radius > 0.0 && magnitude_of(err_angle) > angle_bound)
        fail($sformatf(
             "angle of (%0.0f, %0.0f) plus %0d: got %0d, error %0.2f lsb",
             sample.x,
             sample.y,
             sample.angle,
             out_angle,
             err_angle
             ));
    end
  endtask

  // inputs: random points inside the circle (inside the square for the
  // vectoring mode), the corners, and angles near the quadrant boundaries
  task automatic pick(output sample_t sample);
    real radius;
    real phi;
    int  kind;
    kind = rng.below(10);
    if (kind == 0) begin
      sample.x = (rng.chance(50)) ? -FULL : FULL - 1.0;
      sample.y = (rng.chance(50)) ? -FULL : FULL - 1.0;
    end else if (kind == 1 || VECTORING != 0) begin
      sample.x = real'(int'(rng.below(1 << W)) - (1 << (W - 1)));
      sample.y = real'(int'(rng.below(1 << W)) - (1 << (W - 1)));
    end else begin
      radius = (FULL - 2.0) * real'(rng.below(1 << 20)) / real'(1 << 20);
      phi = 2.0 * 3.14159265358979 * real'(rng.below(1 << 20)) / real'(1 << 20);
      sample.x = $floor(radius * $cos(phi) + 0.5);
      sample.y = $floor(radius * $sin(phi) + 0.5);
    end
    if (rng.chance(20)) sample.angle = (rng.below(8) << (ANGLE_W - 3)) + int'(rng.below(3)) - 1;
    else sample.angle = rng.below(1 << ANGLE_W);
    sample.angle = sample.angle & ((1 << ANGLE_W) - 1);
  endtask

  initial begin
    sample_t next_sample;
    rng = new(SEED);
    done = 1'b0;
    errors = 0;
    checks = 0;
    seen_reset = 1'b0;
    worst_xy = 0.0;
    worst_angle = 0.0;
    aresetn = 1'b0;
    in_valid = 1'b0;
    x = '0;
    y = '0;
    angle = '0;

    for (int cycle = 0; cycle < NCYCLE; cycle++) begin
      @(posedge aclk);

      if (out_valid && seen_reset) begin
        checks++;
        if (inputs.size() == 0) fail("result without input");
        else check(inputs.pop_front());
      end

      if (!aresetn) begin
        inputs.delete();
        seen_reset = 1'b1;
      end else if (in_valid) begin
        sample_t sample;
        sample.x = real'(x);
        sample.y = real'(y);
        sample.angle = int'(angle);
        inputs.push_back(sample);
      end

      aresetn <= !(cycle < 3 || (cycle >= RESET_AT && cycle < RESET_AT + 2));
      pick(next_sample);
      in_valid <= rng.chance(90) && cycle < NCYCLE - ITER - 8;
      x <= W'($rtoi(next_sample.x));
      y <= W'($rtoi(next_sample.y));
      angle <= ANGLE_W'(next_sample.angle);
    end

    if (inputs.size() != 0) fail($sformatf("%0d results missing", inputs.size()));
    if (VECTORING != 0)
      $display(
          "%s: worst magnitude error %0.3f lsb, worst angle error %0.3f lsb above 1/16 scale",
          NAME,
          worst_xy,
          worst_angle
      );
    else $display("%s: worst component error %0.3f lsb", NAME, worst_xy);
    report(NAME, errors, checks);
    done = 1'b1;
  end

endmodule

module tb_lib_cordic;
  logic aclk = 1'b0;
  logic [3:0] done;
  int cycles = 0;

  always #1 aclk = ~aclk;

  lib_cordic_case #(
      .SEED(51),
      .NAME("cordic_rotate_18_16")
  ) u_rotate0 (
      .aclk(aclk),
      .done(done[0])
  );

  lib_cordic_case #(
      .VECTORING(1),
      .SEED     (52),
      .NAME     ("cordic_vector_18_16")
  ) u_vector0 (
      .aclk(aclk),
      .done(done[1])
  );

  lib_cordic_case #(
      .W      (16),
      .ITER   (18),
      .ANGLE_W(20),
      .SEED   (53),
      .NAME   ("cordic_rotate_16_18")
  ) u_rotate1 (
      .aclk(aclk),
      .done(done[2])
  );

  lib_cordic_case #(
      .W        (16),
      .ITER     (18),
      .ANGLE_W  (20),
      .VECTORING(1),
      .SEED     (54),
      .NAME     ("cordic_vector_16_18")
  ) u_vector1 (
      .aclk(aclk),
      .done(done[3])
  );

  // watchdog
  always @(posedge aclk) begin
    cycles <= cycles + 1;
    if (cycles > 40000) begin
      $display("TEST tb_lib_cordic FAIL (watchdog)");
      $fatal(1, "watchdog");
    end
    if (&done) begin
      $display("DONE tb_lib_cordic");
      $finish;
    end
  end

endmodule
