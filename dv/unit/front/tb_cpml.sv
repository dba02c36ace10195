`include "fi_defs.vh"

module tb_cpml;

  localparam MAX_VEC = 131072;
  localparam MAX_EVENT = 512;
  localparam real BOUND_LIMIT_DB = 3.0;
  localparam WATCHDOG = 400000;

  reg                  aclk = 1'b0;
  reg                  aresetn = 1'b0;
  reg                  flush = 1'b0;
  reg                  sv_valid = 1'b0;
  reg  [`FI_VEC_W-1:0] sv_data = '0;
  reg  [`FI_IDX_W-1:0] sv_index = '0;
  reg                  tl_valid = 1'b0;
  reg  [ `FI_TL_W-1:0] tl_event = '0;
  reg                  slip_valid = 1'b0;
  reg                  slip_insert = 1'b0;
  reg  [          5:0] cfg_cpml_win = '0;
  reg  [         15:0] cfg_gate = '0;
  reg                  acq_start = 1'b0;
  reg  [          3:0] acq_log2n = '0;
  wire                 est_valid;
  wire [`FI_EST_W-1:0] est;
  wire [         15:0] sco;
  wire                 events_room;
  wire                 acq_valid;
  wire [        111:0] acq_data;

  always #1 aclk = !aclk;

  fi_cpml dut (
      .aclk        (aclk),
      .aresetn     (aresetn),
      .flush       (flush),
      .sv_valid    (sv_valid),
      .sv_data     (sv_data),
      .sv_index    (sv_index),
      .tl_valid    (tl_valid),
      .tl_event    (tl_event),
      .slip_valid  (slip_valid),
      .slip_insert (slip_insert),
      .cfg_cpml_win(cfg_cpml_win),
      .cfg_gate    (cfg_gate),
      .acq_start   (acq_start),
      .acq_log2n   (acq_log2n),
      .est_valid   (est_valid),
      .est         (est),
      .sco         (sco),
      .events_room (events_room),
      .acq_valid   (acq_valid),
      .acq_data    (acq_data)
  );

  // expected estimates in order
  class scoreboard;
    int unsigned exp_rows[$];
    longint unsigned acq_rows[$];
    int errors;
    int checked;
    int acq_checked;
    bit bound_check;
    real true_cfo;
    real square_sum;
    int square_count;

    function void check_est(logic [`FI_EST_W-1:0] value, logic [15:0] sco_value);
      int unsigned got [8];
      int unsigned want[8];
      got[0] = value[`FI_EST_SYM_LSB+:4];
      got[1] = value[`FI_EST_SLOT_LSB+:16];
      got[2] = value[`FI_EST_TIME_LSB+:8];
      got[3] = value[`FI_EST_CFO_LSB+:16];
      got[4] = value[`FI_EST_METRIC_LSB+:16];
      got[5] = value[`FI_EST_GATE_LSB];
      got[6] = value[`FI_EST_DRIFT_LSB+:2];
      got[7] = sco_value;
      if (bound_check) begin
        add_cfo_error(value[`FI_EST_CFO_LSB+:16]);
      end
      if (exp_rows.size() < 8) begin
        $display("ERROR: unexpected estimate sym %0d slot %0d", got[0], got[1]);
        errors++;
        return;
      end
      for (int k = 0; k < 8; k++) begin
        want[k] = exp_rows[k];
      end
      for (int k = 0; k < 8; k++) begin
        exp_rows.delete(0);
      end
      if (got != want) begin
        $display(
            "ERROR: estimate %0d got sym %0d slot %0d time %0d cfo %0d metric %0d gate %0d drift %0d sco %0d",
            checked, got[0], got[1], got[2], got[3], got[4], got[5], got[6], got[7]);
        $display(
            "       want sym %0d slot %0d time %0d cfo %0d metric %0d gate %0d drift %0d sco %0d",
            want[0], want[1], want[2], want[3], want[4], want[5], want[6], want[7]);
        errors++;
      end
      checked++;
    endfunction

    // error in subcarrier spacings, wrapped to half a spacing
    function void add_cfo_error(logic [15:0] cfo);
      real error;
      error = real'($signed(cfo)) / 65536.0 - true_cfo;
      error = error - $floor(error + 0.5);
      square_sum += error * error;
      square_count++;
    endfunction

    function void check_acq(logic [111:0] value);
      longint unsigned want[4];
      longint unsigned got [4];
      got[0] = value[31:0];
      got[1] = value[63:32];
      got[2] = value[95:64];
      got[3] = value[111:96];
      if (acq_rows.size() < 4) begin
        $display("ERROR: unexpected acquisition output");
        errors++;
        return;
      end
      for (int k = 0; k < 4; k++) begin
        want[k] = acq_rows[k];
      end
      for (int k = 0; k < 4; k++) begin
        acq_rows.delete(0);
      end
      if (got != want) begin
        $display("ERROR: acquisition got %0d %0d %0d %0d want %0d %0d %0d %0d", got[0], got[1],
                 got[2], got[3], want[0], want[1], want[2], want[3]);
        errors++;
      end
      acq_checked++;
    endfunction
  endclass

  scoreboard board;

  reg [`FI_VEC_W-1:0] vectors[0:MAX_VEC-1];
  int unsigned ev_start[MAX_EVENT];
  int unsigned ev_cp[MAX_EVENT];
  int unsigned ev_log2[MAX_EVENT];
  int unsigned ev_scs[MAX_EVENT];
  int unsigned ev_sym[MAX_EVENT];
  int unsigned ev_slot[MAX_EVENT];
  int ev_slip[MAX_EVENT];
  int ev_epoch[MAX_EVENT];

  int unsigned base;
  int unsigned win;
  int unsigned gate;
  int acq_len;
  int unsigned nvec;
  int unsigned nevent;
  int unsigned nacq;
  int unsigned late;
  int unsigned nexp;
  int flush_at;
  int resume;
  int unsigned bound_check;
  int place;
  int unsigned go_at;
  real bound;
  int announced;
  int requests;
  int cycle;
  string case_dir;

  task automatic read_case();
    int fd;
    int code;
    int unsigned row[8];
    longint unsigned arow[4];
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("ERROR: no +case");
      $finish;
    end
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s/case.txt", case_dir);
      $display("cpml %s: FAIL", case_dir);
      $finish;
    end
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        base,
        win,
        gate,
        acq_len,
        nvec,
        nevent,
        nacq,
        late,
        nexp,
        flush_at,
        resume,
        bound_check,
        place,
        go_at
    );
    $fclose(fd);
    if (code != 14) begin
      $display("ERROR: %s/case.txt has %0d of 14 fields", case_dir, code);
      $display("cpml %s: FAIL", case_dir);
      $finish;
    end
    if (bound_check != 0) begin
      fd   = $fopen({case_dir, "/crb.txt"}, "r");
      code = (fd == 0) ? 0 : $fscanf(fd, "%f %f", board.true_cfo, bound);
      if (fd != 0) begin
        $fclose(fd);
      end
      if (code != 2 || bound <= 0.0) begin
        $display("ERROR: no true cfo and bound in %s/crb.txt", case_dir);
        $display("cpml %s: FAIL", case_dir);
        $finish;
      end
      board.bound_check = 1;
    end
    $readmemh({case_dir, "/vectors.hex"}, vectors, 0, nvec - 1);
    fd = $fopen({case_dir, "/events.txt"}, "r");
    for (int k = 0; k < nevent; k++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          ev_start[k],
          ev_cp[k],
          ev_log2[k],
          ev_scs[k],
          ev_sym[k],
          ev_slot[k],
          ev_slip[k],
          ev_epoch[k]
      );
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/expect.txt"}, "r");
    for (int k = 0; k < nexp; k++) begin
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          row[0],
          row[1],
          row[2],
          row[3],
          row[4],
          row[5],
          row[6],
          row[7]
      );
      for (int c = 0; c < 8; c++) begin
        board.exp_rows.push_back(row[c]);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/acq.txt"}, "r");
    for (int k = 0; k < nacq; k++) begin
      code = $fscanf(fd, "%d %d %d %d", arow[0], arow[1], arow[2], arow[3]);
      for (int c = 0; c < 4; c++) begin
        board.acq_rows.push_back(arow[c]);
      end
    end
    $fclose(fd);
  endtask

  function automatic logic [`FI_TL_W-1:0] pack_event(int k);
    logic [`FI_TL_W-1:0] value;
    value = '0;
    value[`FI_TL_START_LSB+:32] = ev_start[k];
    value[`FI_TL_CP_LSB+:10] = ev_cp[k][9:0];
    value[`FI_TL_LOG2_LSB+:4] = ev_log2[k][3:0];
    value[`FI_TL_SCS_LSB] = ev_scs[k][0];
    value[`FI_TL_SYM_LSB+:4] = ev_sym[k][3:0];
    value[`FI_TL_SLOT_LSB+:16] = ev_slot[k][15:0];
    value[`FI_TL_EPOCH_LSB+:`FI_EPOCH_W] = ev_epoch[k][`FI_EPOCH_W-1:0];
    return value;
  endfunction

  // index a comes before index b, modulo 2^32
  function automatic bit earlier(int unsigned a, int unsigned b);
    int unsigned difference;
    difference = a - b;
    return difference[31];
  endfunction

  // events go out one per cycle while the unit shows room; a slip goes with its event on even symbols and a cycle
  // ahead of it on odd ones, as both orders are allowed
  bit slip_early = 0;

  always @(posedge aclk) begin
    tl_valid    <= 1'b0;
    slip_valid  <= 1'b0;
    slip_insert <= 1'b0;
    if (flush) begin
      announced  <= resume;
      slip_early <= 0;
    end else if (announced < requests && announced < nevent && events_room) begin
      if (ev_slip[announced] != 0 && ev_sym[announced][0] && !slip_early) begin
        slip_valid  <= 1'b1;
        slip_insert <= ev_slip[announced] < 0;
        slip_early  <= 1;
      end else begin
        tl_valid   <= 1'b1;
        tl_event   <= pack_event(announced);
        announced  <= announced + 1;
        slip_early <= 0;
        if (ev_slip[announced] != 0 && !ev_sym[announced][0]) begin
          slip_valid  <= 1'b1;
          slip_insert <= ev_slip[announced] < 0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (est_valid) begin
      board.check_est(est, sco);
    end
    if (acq_valid) begin
      board.check_acq(acq_data);
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog");
      $display("cpml %s: FAIL", case_dir);
      $finish;
    end
  end

  initial begin
    int gap;
    int unsigned first_at;
    board = new();
    announced = 0;
    requests = 0;
    cycle = 0;
    read_case();
    cfg_cpml_win = win[5:0];
    cfg_gate = gate[15:0];
    acq_log2n = acq_len[3:0];
    repeat (5) @(posedge aclk);
    aresetn <= 1'b1;
    repeat (2) @(posedge aclk);
    acq_start <= (int'(acq_len) >= 0);
    @(posedge aclk);
    acq_start <= 1'b0;
    repeat (2) @(posedge aclk);
    first_at = late ? ev_start[0] - base : 0;
    for (int unsigned k = 0; k < nvec; k++) begin
      if (k == first_at) begin
        requests = 1;
      end

      // a flush in the middle of a symbol, the timeline picks up a few symbols later
      if (int'(k) == flush_at) begin
        flush <= 1'b1;
        repeat (4) @(posedge aclk);
        flush <= 1'b0;
        requests = resume + 1;
        @(posedge aclk);
      end
      sv_valid <= 1'b1;
      sv_data  <= vectors[k];
      sv_index <= base + k;
      @(posedge aclk);
      sv_valid <= 1'b0;
      // the first event of a placement goes out at its go, and a placed timeline in the past
      // catches up one event a vector
      if (requests == place) begin
        if ((base + k) == go_at) begin
          requests = requests + 1;
        end
      end else if (requests > 0 && requests < nevent && !earlier(
              base + k, ev_start[requests-1]
          )) begin
        requests = requests + 1;
      end
      gap = 1 + (($urandom % 4 == 0) ? ($urandom % 3) : 0);
      repeat (gap) @(posedge aclk);
    end
    repeat (200) @(posedge aclk);
    if (board.exp_rows.size() != 0 || board.acq_rows.size() != 0) begin
      $display("ERROR: %0d estimates and %0d acquisition outputs missing", board.exp_rows.size(),
               board.acq_rows.size());
      board.errors++;
    end
    $display("cpml %s: %0d estimates, %0d acquisition outputs checked", case_dir, board.checked,
             board.acq_checked);

    // cfo error variance of the rtl estimates against the cramer-rao bound
    if (board.bound_check) begin
      real variance;
      real ratio_db;
      if (board.square_count == 0) begin
        $display("ERROR: no estimates for the cfo variance");
        board.errors++;
      end else begin
        variance = board.square_sum / board.square_count;
        ratio_db = 10.0 * $log10(variance / bound);
        $display(
            "cpml %s: cfo error variance %.3e over %0d estimates, bound %.3e, ratio %.2f dB (limit %.1f dB)",
            case_dir, variance, board.square_count, bound, ratio_db, BOUND_LIMIT_DB);
        if (!(ratio_db <= BOUND_LIMIT_DB)) begin
          $display("ERROR: cfo error variance above the bound limit");
          board.errors++;
        end
      end
    end
    if (board.errors == 0) begin
      $display("cpml %s: PASS", case_dir);
    end else begin
      $display("cpml %s: FAIL", case_dir);
    end
    $finish;
  end

endmodule
