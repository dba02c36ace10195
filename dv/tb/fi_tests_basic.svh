// ports idle in reset, tready high afterwards, no output without work
class fi_test_port_idle extends fi_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    env.reset(16);
    env.cycles(1);
    for (int i = 0; i < 200; i++) begin
      @(posedge vif.aclk);
      fi_log::check(vif.rx_tready == 4'hf, $sformatf("s_rx tready %b out of reset", vif.rx_tready));
      fi_log::check(!vif.eq_tvalid && !vif.pbch_tvalid && !vif.meas_tvalid,
                    "output stream valid without any job");
      fi_log::check(!vif.bvalid && !vif.rvalid, "axi4-lite response without a request");
      fi_log::check(!vif.irq_event && !vif.irq_error, "interrupt out of reset");
    end
  endtask
endclass

// samples at the fastest legal pace are all taken without backpressure
class fi_test_rx_pace extends fi_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    longint expect_beats;
    fi_wave_clear();
    fi_wave_num(8, 1, 20, 2, 0);
    fi_wave_chan(1, 4, 1, 0.0, 0.0, 20.0, 0.0, 0.0, 0.0, 12.0, 0, 0, int'(seed));
    env.rx.wave_len = fi_wave_build();
    env.reset(8);
    env.rx.pace = 2.9;
    env.rx.jitter_pct = 0;
    for (int a = 0; a < 4; a++) env.rx.skew[a] = rng.range(0, 12);
    env.rx.start();
    env.cycles(20000);
    env.rx.stop();
    env.cycles(20);
    fi_log::check(env.rx.blocked_cycles == 0, $sformatf(
                  "s_rx held off for %0d lane cycles", env.rx.blocked_cycles));
    expect_beats = longint'(($itor(20000 - 12) / 2.9)) - 2;
    for (int a = 0; a < 4; a++)
      fi_log::check(
          env.rx.beat[a] >= expect_beats, $sformatf(
          "lane %0d took %0d beats, expected at least %0d", a, env.rx.beat[a], expect_beats));
  endtask
endclass

// reset in the middle of sample traffic, ports idle throughout
class fi_test_reset_traffic extends fi_test;
  function new(vif_t vif, string name);
    super.new(vif, name);
  endfunction

  task run();
    fi_wave_clear();
    fi_wave_num(8, 1, 20, 1, 0);
    fi_wave_chan(1, 4, 1, 0.0, 0.0, 20.0, 0.0, 0.0, 0.0, 12.0, 0, 0, int'(seed));
    env.rx.wave_len = fi_wave_build();
    env.reset(8);
    env.rx.start();
    for (int k = 0; k < 4; k++) begin
      int hold = rng.range(1, 20);
      env.cycles(rng.range(50, 600));
      vif.aresetn <= 1'b0;
      for (int i = 0; i < hold; i++) begin
        @(posedge vif.aclk);
        fi_log::check(vif.rx_tready == 4'd0, "s_rx tready high in reset");
      end
      vif.aresetn <= 1'b1;
      @(posedge vif.aclk);
      @(posedge vif.aclk);
      fi_log::check(vif.rx_tready == 4'hf, "s_rx tready low in the first cycle after reset");
    end
    env.rx.stop();
    env.cycles(50);
  endtask
endclass
