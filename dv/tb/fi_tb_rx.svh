// front-end model: one sample per beat on each lane, paced and skewed
class fi_rx_drv;
  vif_t vif;
  fi_rng rng;
  real pace = 2.9;  // mean cycles between beats of a lane, at least 2.9
  int jitter_pct = 20;  // chance of one extra cycle on a beat
  int skew[4] = '{0, 0, 0, 0};  // start delay of each lane, cycles
  int stall_lane = -1;  // lane that pauses for stall_cycles at beat stall_at
  int stall_at = 0;
  int stall_cycles = 0;
  bit enable = 0;
  bit zero_after_end = 1;
  longint limit = -1;  // beats per lane after which the lane pauses
  int wave_len = 0;
  longint beat[4];  // beats accepted per lane
  longint blocked_cycles;  // cycles a presented beat waited for tready
  longint mark_beat = -1;  // lane 0 beat whose acceptance cycle is kept
  longint mark_cycle = 0;
  real credit[4];
  longint due[4];

  bit [63:0] rng_seed;

  function new(vif_t vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
    rng_seed = 64'(seed) * 64'h94d049bb133111eb;
    reset_counts();
  endfunction

  function void reset_counts();
    for (int a = 0; a < 4; a++) begin
      beat[a] = 0;
      credit[a] = 0.0;
      due[a] = 0;
    end
    blocked_cycles = 0;
  endfunction

  function bit [31:0] sample (int lane, longint index);
    if (index >= wave_len && zero_after_end) return 32'd0;
    return 32'(fi_wave_sample(lane, int'(index)));
  endfunction

  // first beat of each lane after start(), relative to now
  task automatic start();
    longint now = longint'(vif.cycle);
    for (int a = 0; a < 4; a++) due[a] = now + 1 + skew[a];
    enable = 1;
  endtask

  task automatic stop();
    enable = 0;
  endtask

  // run until every lane has delivered the given number of beats in total
  task automatic run_to(longint beats, int max_cycles = 1000000);
    int n = 0;
    limit = beats;
    if (!enable) start();
    while (n < max_cycles) begin
      bit done = 1;
      for (int a = 0; a < 4; a++) if (beat[a] < beats) done = 0;
      if (done) break;
      @(posedge vif.aclk);
      n++;
    end
    if (n >= max_cycles) fi_log::error($sformatf("lanes did not reach beat %0d", beats));
  endtask

  // the jitter of a beat depends on its index only, so the lanes keep their skew
  function int interval(int a);
    int step;
    bit [63:0] h = (64'(beat[a]) + 64'h9e3779b97f4a7c15) * 64'hbf58476d1ce4e5b9 ^ rng_seed;
    credit[a] += pace;
    step = int'($floor(credit[a]));
    credit[a] -= step;
    if (jitter_pct > 0 && int'(h[40:33] % 100) < jitter_pct) begin
      step++;
      credit[a] -= 1.0;
    end
    if (step < 2) begin
      credit[a] -= 2 - step;
      step = 2;
    end
    return step;
  endfunction

  task automatic run();
    bit [3:0] valid = '0;
    bit [3:0][31:0] data = '0;
    forever begin
      @(posedge vif.aclk);
      for (int a = 0; a < 4; a++) begin
        // the front end shares the reset and offers the same beat again afterwards
        if (!vif.aresetn) begin
          valid[a] = 0;
          continue;
        end
        if (valid[a] && vif.rx_tready[a]) begin
          beat[a]++;
          if (a == 0 && beat[a] == mark_beat + 1) mark_cycle = longint'(vif.cycle);
          valid[a] = 0;
          due[a]   = longint'(vif.cycle) + interval(a);
          if (a == stall_lane && beat[a] == stall_at) due[a] += stall_cycles;
        end else if (valid[a]) begin
          blocked_cycles++;
        end
        if (!valid[a] && enable && longint'(vif.cycle) + 1 >= due[a] &&
            (limit < 0 || beat[a] < limit)) begin
          valid[a] = 1;
          data[a]  = sample (a, beat[a]);
        end
      end
      vif.rx_tvalid <= valid;
      vif.rx_tdata  <= data;
    end
  endtask
endclass
