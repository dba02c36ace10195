// fi_ingress through the registers: NCO phase, sample index, power and clip counts
class fi_test_ingress_nco extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task automatic compare(string when, int windows_min);
    bit [31:0] v;
    fw.rd(R_NCO_PHASE, v);
    fi_log::check(v == 32'(fm_ingress_get(0, 0)), $sformatf(
                  "%s NCO_PHASE %08h, model %08h", when, v, fm_ingress_get(0, 0)));
    fw.rd(R_SV_INDEX, v);
    // sv_index is the index of the latest vector
    fi_log::check(v == 32'(fm_ingress_get(1, 0) - 1), $sformatf(
                  "%s SV_INDEX %08h after %0d vectors", when, v, fm_ingress_get(1, 0)));
    for (int a = 0; a < 4; a++) begin
      fw.rd(16'(R_PWR0 + 4 * a), v);
      fi_log::check(v == 32'(fm_ingress_get(2, a)), $sformatf(
                    "%s PWR%0d %08h, model %08h", when, a, v, fm_ingress_get(2, a)));
      fw.rd(16'(R_CLIP0 + 4 * a), v);
      fi_log::check(v[15:0] == 16'(fm_ingress_get(3, a)), $sformatf(
                    "%s CLIP%0d %0d, model %0d", when, a, v[15:0], fm_ingress_get(3, a)));
    end
    fi_log::check(fm_ingress_get(5, 0) >= windows_min, "power window never completed in the model");
  endtask

  task run();
    int log2win = 6;
    longint total = 0;
    bit [1:0] resp;
    int len;
    fi_wave_clear();
    fi_wave_num(8, 1, 20, 3, 0);
    fi_wave_chan(1, 4, 1, 0.0, 0.0, 25.0, 1500.0, 0.0, 0.0, 9.0, 0, 0, int'(seed));
    fi_wave_clip(3000, 200, 14.0);
    len = fi_wave_build();
    env.rx.wave_len = len;
    start_clean();
    fm_ingress_reset(10);

    // power window through the shadow set, applied at once without a timeline
    fw.wr(R_SH_INGRESS, {11'd0, 5'(log2win), 16'd0});
    fw.arm(resp);
    fi_log::check(resp == RESP_OKAY, "arm of the power window refused");
    fm_ingress_window(log2win);

    for (int step = 0; step < 4; step++) begin
      bit [31:0] word = step == 0 ? 32'h0 : 32'(rng.next());
      int count = rng.range(500, 2500);
      if (step > 0) begin
        fw.wr(R_NCO_LOAD, word);
        fm_ingress_nco(int'(word));
      end
      env.rx.run_to(total + count);
      total += count;
      env.cycles(40);
      fm_ingress_run(count);
      compare($sformatf("step %0d", step), 1);
    end
    fi_log::info($sformatf(
                 "%0d vectors, %0d clipped samples in the waveform", total, fi_wave_nclip()));
  endtask
endclass

// lanes skewed by up to seven beats pair without error and without changing the vectors
class fi_test_lane_skew extends fi_test_ingress_nco;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    bit [31:0] v;
    for (int a = 0; a < 4; a++) env.rx.skew[a] = a == 0 ? 0 : rng.range(0, 20);
    env.rx.skew[rng.range(1, 3)] = 20;
    super.run();
    fw.rd(R_CNT_LANE_ERR, v);
    fi_log::check(v == 0, $sformatf("%0d lane errors with skewed lanes", v));
  endtask
endclass

// one lane stalls beyond the alignment buffer, the block reports it and pairs again
class fi_test_lane_error extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    bit [31:0] v;
    bit [31:0] status;
    fi_record recs[$];
    int len;
    fi_wave_clear();
    fi_wave_num(8, 1, 20, 2, 0);
    fi_wave_chan(1, 4, 1, 0.0, 0.0, 20.0, 0.0, 0.0, 0.0, 12.0, 0, 0, int'(seed));
    len = fi_wave_build();
    env.rx.wave_len = len;
    start_clean();
    fw.wr(R_ERR_ENABLE, 32'd1 << ERR_LANE);
    env.rx.stall_lane = rng.range(0, 3);
    env.rx.stall_at = 1000;
    env.rx.stall_cycles = 60;
    env.rx.run_to(3000);
    env.cycles(50);
    fw.rd(R_CNT_LANE_ERR, v);
    fi_log::check(v >= 1, "no lane error for a lane 20 beats behind");
    fw.rd(R_ERR_STATUS, status);
    fi_log::check(status[ERR_LANE], "ERR_STATUS.LANE not set");
    fi_log::check(vif.irq_error, "irq_error low with the LANE enable");
    records(`FI_REC_ERROR, recs);
    fi_log::check(recs.size() == int'(v), $sformatf(
                  "%0d LANE records for %0d errors", recs.size(), v));
    foreach (recs[i])
      fi_log::check(fi_rec_check::is_error(recs[i], ERRREC_LANE), "not a LANE record");
    // paired again: no further error while the lanes stay together
    env.rx.stall_lane = -1;
    env.rx.run_to(len);
    env.cycles(50);
    expect_reg(R_CNT_LANE_ERR, v, 32'hffffffff, "CNT_LANE_ERR after the lanes realigned");
  endtask
endclass

// m_meas held off: every record either arrives whole or is counted as dropped
class fi_test_meas_drop extends fi_reg_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    bit [1:0] resp;
    bit [31:0] v;
    bit [31:0] data;
    int n = 30;
    int received;
    start_clean();
    env.meas.hold = 1;
    for (int k = 0; k < n; k++) begin
      fw.axil.read(16'h0030, data, resp);
      fi_log::check(resp == RESP_SLVERR, "unmapped read answered OKAY");
    end
    env.cycles(100);
    fw.rd(R_CNT_MEAS_DROP, v);
    fi_log::check(v > 0, "no record dropped with m_meas held off");
    fw.rd(R_ERR_STATUS, data);
    fi_log::check(data[ERR_MEAS_DROP], "ERR_STATUS.MEAS_DROP not set");
    env.meas.hold = 0;
    env.cycles(500);
    received = 0;
    foreach (env.meas.records[i])
      if (fi_rec_check::is_error(env.meas.records[i], ERRREC_BUS)) received++;
    fi_log::check(received + int'(v) == n, $sformatf(
                  "%0d BUS records received and %0d dropped for %0d errors", received, v, n));
    fw.wr(R_CNT_MEAS_DROP, 0);
    expect_reg(R_CNT_MEAS_DROP, 0, 32'hffffffff, "CNT_MEAS_DROP after the clear");
  endtask
endclass
