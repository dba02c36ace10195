class fi_env;
  vif_t vif;
  fi_axil axil;
  fi_rx_drv rx;
  fi_stream_mon eq;
  fi_stream_mon pbch;
  fi_stream_mon meas;
  fi_cover coverage;

  function new(vif_t vif, longint unsigned seed);
    this.vif = vif;
    axil = new(vif, seed ^ 64'h11);
    rx = new(vif, seed ^ 64'h22);
    eq = new(vif, STREAM_EQ, seed ^ 64'h33);
    pbch = new(vif, STREAM_PBCH, seed ^ 64'h44);
    meas = new(vif, STREAM_MEAS, seed ^ 64'h55);
    coverage = new(vif);
  endfunction

  task automatic start();
    fork
      axil.watch();
      rx.run();
      eq.run();
      pbch.run();
      meas.run();
      coverage.run();
    join_none
  endtask

  task automatic cycles(int n);
    repeat (n) @(posedge vif.aclk);
  endtask

  // synchronous reset held for the given cycles, released at a clock edge
  task automatic reset(int hold = 8);
    vif.aresetn <= 1'b0;
    cycles(hold);
    vif.aresetn <= 1'b1;
  endtask

  // set the backpressure of all three output streams
  function void backpressure(int pct);
    eq.ready_pct   = pct;
    pbch.ready_pct = pct;
    meas.ready_pct = pct;
  endfunction
endclass

class fi_test;
  string name;
  vif_t vif;
  fi_env env;
  longint unsigned seed;
  fi_rng rng;

  function new(vif_t vif, string name);
    this.vif  = vif;
    this.name = name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    env = new(vif, seed);
    fi_log::vif = vif;
    fi_log::test_name = name;
  endfunction

  virtual task run();
  endtask

  task automatic run_all();
    fi_log::info($sformatf("test %s seed %0d", name, seed));
    env.start();
    run();
  endtask
endclass
