class fi_log;
  static vif_t vif;
  static int errors = 0;
  static int checks = 0;
  static int max_print = 60;

  static function longint unsigned now();
    return vif == null ? 0 : vif.cycle;
  endfunction

  static function void error(string msg);
    errors++;
    if (errors <= max_print) $display("ERROR @%0d %s", now(), msg);
    else if (errors == max_print + 1) $display("ERROR further errors not printed");
  endfunction

  // stop at once, for a testbench that cannot go on (a bus that never answers)
  static string test_name = "";
  static function void fatal(string msg);
    error(msg);
    finish(test_name);
    $finish;
  endfunction

  static function void info(string msg);
    $display("INFO  @%0d %s", now(), msg);
  endfunction

  // one passed comparison, or an error
  static function void check(bit ok, string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  static function void finish(string name);
    if (errors == 0 && checks == 0) error("no check ran");
    if (errors == 0) $display("TEST %s PASS checks=%0d", name, checks);
    else $display("TEST %s FAIL errors=%0d checks=%0d", name, errors, checks);
  endfunction
endclass

// xorshift stream for payloads and pacing, reproducible from one seed
class fi_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = seed * 64'h9e3779b97f4a7c15 + 64'h632be59bd9b4e019;
    if (state == 0) state = 1;
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545f4914f6cdd1d;
  endfunction

  function int unsigned range(int unsigned lo, int unsigned hi);
    bit [63:0] v = next();
    if (hi <= lo) return lo;
    return lo + int'(v[63:32] % (hi - lo + 1));
  endfunction

  // true with probability pct percent
  function bit chance(int pct);
    return range(0, 99) < pct;
  endfunction
endclass

// a model run whose loops would take pilot inputs in no recorded order fails
function automatic void fi_model_run(int vectors);
  fm_top_run(vectors);
  fi_log::check(fm_top_unordered() == 0, $sformatf(
                "%0d pilot inputs reach an enabled loop with no order given to the model",
                fm_top_unordered()));
  fi_log::check(fm_top_early_takes() == 0, $sformatf(
                "%0d placements taken while work of the epoch they reuse was in the block",
                fm_top_early_takes()));
  fi_log::check(fm_top_late_takes() == 0, $sformatf(
                "%0d placements into the past taken while the samples ran, which the model does not follow",
                fm_top_late_takes()));
  fi_log::check(fm_top_untaken() == 0, "a placement was still pending when the samples ended");
  fi_log::check(fm_top_late(1) == 0, $sformatf(
                "%0d CP estimates late or not, or before or after a placement or a LOOPS record, by cycles that the model does not follow",
                fm_top_late(1)));
endfunction
