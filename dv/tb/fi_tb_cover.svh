localparam int MAIN_IDLE = 0;
localparam int MAIN_SEARCH = 1;
localparam int MAIN_TIMELINE = 2;
localparam int MAIN_QUEUED = 3;
localparam int MAIN_OUTPUT = 4;

// a job as the bus monitor saw it committed
class fi_cover_job;
  int jtype;
  int slot;
  int estimates;
  int first_rs;
endclass

// cover points of the test plan, sampled by a passive monitor of the ports: descriptors at
// their accepted commit, state from the registers whenever a test reads them
class fi_cover;
  vif_t vif;

  // sampled values
  int   kind;
  int   kind_rank;
  int   eqmode;
  int   weights;
  int   kernel;
  int   alloc;
  int   bundle;
  int   carrier_edge;
  int   tmode;
  bit   extrap;
  int   double_kind;
  int   pages_used;
  int   queued;
  int   cause;
  bit   waiting;
  int   stream;
  int   stall;
  int   event_kind;
  int   main_state;
  int   go_where;

  covergroup cg_kind;
    cp_kind: coverpoint kind {
      bins pdsch = {0}; bins pdcch = {1}; bins trs = {2}; bins ssb = {3}; bins hold = {4};
    }
  endgroup

  covergroup cg_job;
    cp_kind_rank: coverpoint kind_rank {
      bins pdsch_r1 = {1};
      bins pdsch_r2 = {2};
      bins pdsch_r3 = {3};
      bins pdsch_r4 = {4};
      bins pdcch_r1 = {5};
    }
    cp_eqmode: coverpoint eqmode {bins mmse_irc = {0}; bins mmse = {1}; bins zf = {2};}
    x_kind_rank_mode: cross cp_kind_rank, cp_eqmode;
    cp_weights: coverpoint weights {
      bins r3_pair = {0}; bins r3_element = {1}; bins r4_pair = {2}; bins r4_element = {3};
    }
  endgroup

  covergroup cg_estimate;
    cp_kernel: coverpoint kernel {
      bins linear = {0};
      bins second = {1};
      bins cubic = {2};
      bins parabolic = {3};
      bins set_a = {4};
      bins set_b = {5};
    }
    cp_alloc: coverpoint alloc {
      bins one_prb = {1}; bins two_prb = {2}; bins few = {3}; bins many = {4};
    }
    x_kernel_alloc: cross cp_kernel, cp_alloc;
    cp_bundle: coverpoint bundle {
      bins whole = {0}; bins prb2 = {1}; bins prb4 = {2}; bins prb8 = {3}; bins prb16 = {4};
    }
    cp_edge: coverpoint carrier_edge {
      bins inner = {0}; bins lower = {1}; bins upper = {2}; bins both = {3};
    }
    x_bundle_edge: cross cp_bundle, cp_edge;
    cp_tmode: coverpoint tmode {bins hold = {0}; bins linear = {1}; bins wiener = {2};}
    cp_extrap: coverpoint extrap {bins interpolate = {0}; bins extrapolate = {1};}
    x_time: cross cp_tmode, cp_extrap;
    cp_double: coverpoint double_kind {
      bins single = {0};
      bins pair_one = {1};
      bins pair_two = {2};
      bins pair_one_tcc = {3};
      bins pair_two_tcc = {4};
    }
  endgroup

  covergroup cg_pages;
    cp_pages: coverpoint pages_used {
      bins none = {0};
      bins few = {[1 : 4]};
      bins some = {[5 : 9]};
      bins many = {[10 : 14]};
      bins nearly_all = {[15 : 17]};
      bins all = {18};
    }
  endgroup

  covergroup cg_queue;
    cp_queue: coverpoint queued {
      bins empty = {0}; bins some = {[1 : 8]}; bins most = {[9 : 15]}; bins full = {16};
    }
  endgroup

  covergroup cg_refusal;
    cp_cause: coverpoint cause {
      bins full = {1};
      bins type_code = {2};
      bins symbols = {3};
      bins pattern = {4};
      bins ports = {5};
      bins prb = {6};
      bins bundle = {7};
      bins mode = {8};
      bins scale = {9};
      bins ssb = {10};
      bins late = {11};
    }
  endgroup

  covergroup cg_reserve;
    cp_waiting: coverpoint waiting {bins served = {0}; bins waits = {1};}
  endgroup

  covergroup cg_stall;
    cp_stream: coverpoint stream {bins m_eq = {0}; bins m_pbch = {1}; bins m_meas = {2};}
    cp_stall: coverpoint stall {
      bins one = {1}; bins short_run = {2}; bins long_run = {3}; bins hold_off = {4};
    }
    x_stream_stall: cross cp_stream, cp_stall;
  endgroup

  covergroup cg_event;
    cp_event: coverpoint event_kind {bins reset = {0}; bins flush = {1};}
    cp_state: coverpoint main_state {
      bins idle = {MAIN_IDLE};
      bins search = {MAIN_SEARCH};
      bins timeline = {MAIN_TIMELINE};
      bins queued = {MAIN_QUEUED};
      bins streaming = {MAIN_OUTPUT};
    }
    x_event_state: cross cp_event, cp_state;
  endgroup

  covergroup cg_place;
    cp_go: coverpoint go_where {bins cp = {0}; bins body = {1}; bins pending = {2};}
  endgroup

  // what the monitor knows of the block
  bit [31:0] staged[24];
  int n_prb = 273;
  int shadow_n_prb = 273;
  bit placed;
  bit searching;
  longint last_output = -100000;
  int open_jobs;
  fi_cover_job pending;
  fi_cover_job by_tag[16];
  bit refused;
  bit [31:0] job_state;
  bit [31:0] resources;
  bit [31:0] tl_pos;
  int scs = 1;
  int log2 = 12;
  int shadow_scs = 1;
  int shadow_log2 = 12;
  bit [31:0] vector_index;
  bit vectors_seen;
  bit [31:0] place_index;
  bit [31:0] place_pos;
  bit grid_valid;
  bit [31:0] grid_index;
  int grid_sym;
  bit pending_read;
  bit go_after_pending;

  function new(vif_t vif);
    this.vif = vif;
    cg_kind = new;
    cg_job = new;
    cg_estimate = new;
    cg_pages = new;
    cg_queue = new;
    cg_refusal = new;
    cg_reserve = new;
    cg_stall = new;
    cg_event = new;
    cg_place = new;
  endfunction

  function int state_now();
    if (longint'(vif.cycle) - last_output < 2000) return MAIN_OUTPUT;
    if (open_jobs > 0) return MAIN_QUEUED;
    if (placed) return MAIN_TIMELINE;
    if (searching) return MAIN_SEARCH;
    return MAIN_IDLE;
  endfunction

  function void sample_event(int kind_code);
    event_kind = kind_code;
    main_state = state_now();
    cg_event.sample();
  endfunction

  function void forget();
    placed = 0;
    grid_valid = 0;
    pending_read = 0;
    go_after_pending = 0;
    searching = 0;
    open_jobs = 0;
    pending = null;
    foreach (by_tag[t]) by_tag[t] = null;
  endfunction

  function int symbol_length(int sym);
    int units = sym == 0 || (!scs && sym == 7) ? (scs ? 11 : 10) : 9;
    return (1 << log2) + (1 << log2) / 128 * units;
  endfunction

  // A GO against the symbol grid of the previous GO, from the latest vector out of fi_ingress.
  // Slips move the grid by a sample each, so a GO within a sample or two of a CP boundary can
  // be counted on the wrong side.
  function void go_written();
    longint offset;
    longint slot_length = 0;
    int sym = 0;
    if (grid_valid && vectors_seen && $signed(vector_index + 1 - grid_index) >= 0) begin
      for (int l = 0; l < 14; l++) slot_length += symbol_length(l);
      offset = longint'(vector_index + 1 - grid_index);
      for (int l = 0; l < grid_sym; l++) offset += symbol_length(l);
      offset = offset % slot_length;
      while (offset >= symbol_length(sym)) begin
        offset -= symbol_length(sym);
        sym++;
      end
      go_where = offset < symbol_length(sym) - (1 << log2) ? 0 : 1;
      cg_place.sample();
    end
    go_after_pending = pending_read;
    grid_valid = 1;
    grid_index = place_index;
    grid_sym = int'(place_pos[3:0]);
  endfunction

  // a GO between two TL_POS reads that both show PLACE_PENDING
  function void pending_seen(bit pending);
    if (pending && go_after_pending) begin
      go_where = 2;
      cg_place.sample();
    end
    go_after_pending = 0;
    pending_read = pending;
  endfunction

  // an accepted commit of the staged descriptor
  function void committed();
    fi_desc d = new;
    fi_cover_job j = new;
    bit [31:0] syms = staged[1];
    bit [31:0] pattern = staged[2];
    bit [31:0] ports = staged[3];
    bit [31:0] prb = staged[4];
    bit [31:0] mode = staged[6];
    int start = int'(prb[8:0]);
    int count = int'(prb[17:9]);
    d.jtype = staged[0][2:0];
    d.rs_mask = {2'b00, syms[13:0]};
    d.dbl = pattern[11];
    kind = int'(staged[0][2:0]);
    cg_kind.sample();
    j.jtype = kind;
    j.slot = int'(staged[0][31:16]);
    j.estimates = d.is_rs_job() ? d.estimates() : 0;
    j.first_rs = d.is_rs_job() ? d.rs_symbol(0) : 0;
    pending = j;
    open_jobs++;
    if (!d.is_rs_job()) return;

    eqmode = int'(mode[1:0]);
    kind_rank = kind == 0 ? int'(ports[2:0]) : kind == 1 ? 5 : 0;
    weights = ports[2:0] == 3 ? int'(mode[2]) : ports[2:0] == 4 ? 2 + int'(mode[2]) : -1;
    if (kind <= 1) cg_job.sample();

    kernel = int'(mode[6:4]);
    alloc = count <= 2 ? count : count < 8 ? 3 : 4;
    bundle = int'(prb[20:18]);
    carrier_edge = (start == 0 ? 1 : 0) + (start + count == n_prb ? 2 : 0);
    tmode = int'(mode[9:8]);
    extrap = mode[11];
    double_kind = 0;
    if (pattern[11]) begin
      bit tcc = ports[11] | ports[15] | ports[19] | ports[23];
      double_kind = (j.estimates > 1 ? 2 : 1) + (tcc ? 2 : 0);
    end
    cg_estimate.sample();
  endfunction

  // reservation waits when an active RS job whose first RS page must be written holds no
  // entries while fewer are free than it needs
  function void check_waiting();
    int free = 6 - $countones(resources[21:16]);
    waiting = 0;
    for (int t = 0; t < 16; t++) begin
      fi_cover_job j = by_tag[t];
      int position;
      if (j == null || job_state[2*t+:2] != 2'd2 || j.estimates == 0 || resources[t]) continue;
      position = (int'(tl_pos[31:16]) - j.slot) * 14 + int'(tl_pos[3:0]) - j.first_rs;
      if (position >= 2 && free < j.estimates) waiting = 1;
    end
    cg_reserve.sample();
  endfunction

  function void read_done(bit [15:0] addr, bit [31:0] data);
    case (addr)
      R_STATE: begin
        pages_used = 18 - int'(data[28:24]);
        cg_pages.sample();
      end
      R_QUEUE: begin
        queued = int'(data[4:0]);
        cg_queue.sample();
      end
      R_COMMIT: begin
        if (refused) begin
          cause = int'(data[20:16]);
          cg_refusal.sample();
          refused = 0;
        end else if (pending != null) begin
          by_tag[data[3:0]] = pending;
          pending = null;
        end
      end
      R_JOB_STATE: job_state = data;
      R_RESOURCES: resources = data;
      R_TL_POS: begin
        tl_pos = data;
        check_waiting();
        pending_seen(data[5]);
      end
      default: ;
    endcase
  endfunction

  function void write_done(bit [15:0] addr, bit [31:0] data, bit [1:0] resp);
    if (addr >= R_DESC0 && addr < R_DESC0 + 96 && resp == RESP_OKAY)
      staged[(addr-R_DESC0)/4] = data;
    case (addr)
      R_COMMIT: begin
        refused = resp != RESP_OKAY;
        if (!refused) committed();
      end
      R_CTRL: begin
        if (data[0]) begin
          sample_event(1);
          forget();
        end
        if (data[1]) searching = 1;
        if (data[2]) placed = 0;
      end
      R_PLACE_CMD:
      if (data[0]) begin
        placed = 1;
        go_written();
      end
      R_PLACE_INDEX: place_index = data;
      R_PLACE_POS: place_pos = data;
      R_SH_NUMER: begin
        shadow_n_prb = int'(data[24:16]);
        shadow_scs = int'(data[0]);
        shadow_log2 = int'(data[7:4]);
      end
      R_SH_ARM:
      if (data[0] && resp == RESP_OKAY) begin
        n_prb = shadow_n_prb;
        scs = shadow_scs;
        log2 = shadow_log2;
      end
      default: ;
    endcase
  endfunction

  // a record that ends a job or a search
  function void record_done(bit [31:0] word0);
    if (word0[7:0] == `FI_REC_JOB && open_jobs > 0) open_jobs--;
    if (word0[7:0] == `FI_REC_SEARCH) searching = 0;
  endfunction

  task automatic run();
    bit [15:0] aw_addr;
    bit [31:0] w_data;
    bit aw_seen = 0;
    bit w_seen = 0;
    bit [15:0] ar_addr;
    bit [15:0] write_addr[$];
    bit [31:0] write_data[$];
    bit [15:0] read_addr[$];
    bit first_word = 1;
    bit was_reset = 0;
    int run_length[3] = '{0, 0, 0};
    forever begin
      @(posedge vif.aclk);
      if (!vif.aresetn) begin
        if (!was_reset) sample_event(0);
        was_reset = 1;
        forget();
        aw_seen = 0;
        w_seen  = 0;
        write_addr.delete();
        write_data.delete();
        read_addr.delete();
        first_word = 1;
        n_prb = 273;
        shadow_n_prb = 273;
        scs = 1;
        log2 = 12;
        shadow_scs = 1;
        shadow_log2 = 12;
        vectors_seen = 0;
        continue;
      end
      was_reset = 0;

      if (vif.sv_valid) begin
        vector_index = vif.sv_index;
        vectors_seen = 1;
      end

      // bus
      if (vif.awvalid && vif.awready) begin
        aw_addr = vif.awaddr;
        aw_seen = 1;
      end
      if (vif.wvalid && vif.wready) begin
        w_data = vif.wdata;
        w_seen = 1;
      end
      if (aw_seen && w_seen) begin
        write_addr.push_back(aw_addr & 16'hfffc);
        write_data.push_back(w_data);
        aw_seen = 0;
        w_seen  = 0;
      end
      if (vif.bvalid && vif.bready && write_addr.size() > 0)
        write_done(write_addr.pop_front(), write_data.pop_front(), vif.bresp);
      if (vif.arvalid && vif.arready) read_addr.push_back(vif.araddr & 16'hfffc);
      if (vif.rvalid && vif.rready && read_addr.size() > 0)
        read_done(read_addr.pop_front(), vif.rdata);

      // outputs
      if ((vif.eq_tvalid && vif.eq_tready) || (vif.pbch_tvalid && vif.pbch_tready))
        last_output = longint'(vif.cycle);
      if (vif.meas_tvalid && vif.meas_tready) begin
        if (first_word) record_done(vif.meas_tdata);
        first_word = vif.meas_tlast;
      end
      stalls(0, vif.eq_tvalid, vif.eq_tready, run_length[0]);
      stalls(1, vif.pbch_tvalid, vif.pbch_tready, run_length[1]);
      stalls(2, vif.meas_tvalid, vif.meas_tready, run_length[2]);
    end
  endtask

  // a stall is sampled when it ends, or once it reaches 256 cycles
  function void stalls(int which, bit valid, bit ready, ref int length);
    if (valid && !ready) begin
      length++;
      if (length == 256) begin
        stream = which;
        stall = 4;
        cg_stall.sample();
      end
      return;
    end
    if (length > 0 && length < 256) begin
      stream = which;
      stall = length == 1 ? 1 : length < 16 ? 2 : 3;
      cg_stall.sample();
    end
    length = 0;
  endfunction
endclass
