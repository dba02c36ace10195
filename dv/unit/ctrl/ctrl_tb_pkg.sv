`timescale 1ns / 1ps
`include "fi_defs.vh"

package ctrl_tb_pkg;

  localparam int NJOB = 16;
  localparam int NPAGE = 18;
  localparam int NENTRY = 6;
  localparam int DESC_WORDS = 24;

  // register addresses, from the register map
  localparam bit [15:0] R_ID = 16'h0000, R_VERSION = 16'h0004, R_CAPS = 16'h0008;
  localparam bit [15:0] R_CTRL = 16'h0010, R_STATE = 16'h0014;
  localparam bit [15:0] R_EVT_STATUS = 16'h0020, R_ERR_STATUS = 16'h0024;
  localparam bit [15:0] R_EVT_ENABLE = 16'h0028, R_ERR_ENABLE = 16'h002C;
  localparam bit [15:0] R_CNT_MEAS_DROP = 16'h0040, R_CNT_PAGE_DROP = 16'h0044;
  localparam bit [15:0] R_CNT_REFUSED = 16'h0048, R_CNT_LANE_ERR = 16'h004C;
  localparam bit [15:0] R_CNT_RETIRED = 16'h0050, R_SLIP_COUNT = 16'h0054, R_NCO_PHASE = 16'h0058;
  localparam bit [15:0] R_MEAS_LIMIT = 16'h0060;
  localparam bit [15:0] R_SH_NUMER = 16'h0100, R_SH_ARM = 16'h0120, R_ACT_NUMER = 16'h0140;
  localparam bit [15:0] R_PLACE_INDEX = 16'h0180, R_PLACE_POS = 16'h0184, R_PLACE_CMD = 16'h0188;
  localparam bit [15:0] R_RENUM = 16'h018C, R_NCO_LOAD = 16'h0190, R_TL_POS = 16'h0194;
  localparam bit [15:0] R_SV_INDEX = 16'h0198, R_SRCH_WINDOW = 16'h01C0, R_SRCH_STATUS = 16'h01C4;
  localparam bit [15:0] R_PEAK0 = 16'h0200, R_EST_POS = 16'h0240, R_EST_TIMING = 16'h0244;
  localparam bit [15:0] R_EST_METRIC = 16'h0248, R_CPML_SCO = 16'h024C, R_CPML_ACQ_CFG = 16'h0250;
  localparam bit [15:0] R_CPML_ACQ_COUNT = 16'h0254, R_PWR0 = 16'h0280, R_CLIP0 = 16'h0290;
  localparam bit [15:0] R_AFC_WORD = 16'h02A0, R_TIM_ERR = 16'h02A4, R_PIL_CFO = 16'h02A8;
  localparam bit [15:0] R_FPT_TIMING = 16'h02AC, R_DESC0 = 16'h0400, R_COMMIT = 16'h0480;
  localparam bit [15:0] R_QUEUE = 16'h0484, R_JOB_STATE = 16'h0488, R_HOLD_RELEASE = 16'h048C;
  localparam bit [15:0] R_RESOURCES = 16'h0490, R_PAGE_FREE = 16'h0494, R_COEF = 16'h4000;

  localparam bit [1:0] OKAY = 2'b00, SLVERR = 2'b10;

  // refusal causes
  localparam int C_NONE = 0, C_FULL = 1, C_TYPE = 2, C_SYMBOLS = 3, C_PATTERN = 4, C_PORTS = 5;
  localparam int C_PRB = 6, C_BUNDLE = 7, C_MODE = 8, C_SCALE = 9, C_SSB = 10, C_LATE = 11;

  // job outcomes
  localparam int O_DONE = 0, O_LATE = 1, O_UNFIT = 2, O_FLUSHED = 3, O_FAILED = 4;

  typedef bit [31:0] desc_t[DESC_WORDS];

  typedef struct {
    int unsigned words[$];
    int unsigned cycle;
  } record_t;

  typedef struct {
    bit [`FI_LSWI_W-1:0] wi;
    int unsigned cycle;
  } ls_item_t;

  typedef struct {
    bit [`FI_EQWI_W-1:0] wi;
    int unsigned cycle;
  } eq_item_t;

  typedef struct {
    bit [`FI_SSBWI_W-1:0] wi;
    int unsigned cycle;
  } ssb_item_t;

  // pass and fail bookkeeping
  class Score;
    int passed;
    int failed;
    string current;

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL [%s] %s", current, what);
      end
    endfunction
  endclass

  // reference rules written from the register map
  class RefModel;
    // commit checks in table order, without FULL and LATE
    static function int desc_cause(desc_t d, int n_prb);
      bit [2:0] job_type = d[0][2:0];
      bit [13:0] rs = d[1][13:0];
      bit [13:0] data = d[1][29:16];
      bit pair = d[2][0];
      int spacing = d[2][3:1];
      int offset = d[2][6:4];
      int gstep = d[2][8:7];
      int ngroup = d[2][10:9];
      bit dbl = d[2][11];
      bit fcc = d[2][12];
      bit [2:0] nodata = d[2][15:13];
      int rank = d[3][2:0];
      int prb_start = d[4][8:0];
      int prb_count = d[4][17:9];
      int bundle = d[4][20:18];
      int pscale = d[5][7:0];
      int eqmode = d[6][1:0];
      int kernel = d[6][6:4];
      int tmode = d[6][9:8];
      int width = pair ? 2 : 1;
      bit rs_job = (job_type <= 2);
      bit single = (job_type == 1) || (job_type == 2);
      int nbits;
      int nest;
      bit [3:0] fields[4];
      if (job_type > 4) return C_TYPE;

      // symbols
      if (rs_job) begin
        nbits = $countones(rs);
        nest  = dbl ? nbits / 2 : nbits;
        if (d[1][15:14] != 0 || d[1][31:30] != 0) return C_SYMBOLS;
        if (rs == 0) return C_SYMBOLS;
        if (job_type == 2 && data != 0) return C_SYMBOLS;
        if (job_type != 2 && data == 0) return C_SYMBOLS;
        if (dbl) begin
          int l = 0;
          if (nbits % 2 != 0) return C_SYMBOLS;
          while (l < 14) begin
            if (rs[l]) begin
              if (l == 13 || !rs[l+1]) return C_SYMBOLS;
              l += 2;
            end else begin
              l++;
            end
          end
        end
        if (nest < 1 || nest > 4 || (dbl && nest > 2)) return C_SYMBOLS;
        if ((rs & data) != 0 && $countones(nodata) * width >= spacing) return C_SYMBOLS;
      end
      if (job_type == 3 && d[1][3:0] > 10) return C_SYMBOLS;
      if (job_type == 4 && rs == 0) return C_SYMBOLS;
      if (!rs_job) begin
        if (job_type == 3) begin
          if (int'(d[2][11:0]) + 240 > 12 * n_prb) return C_SSB;
          if (d[2][13:12] > 2) return C_SSB;
          if (d[2][15] && d[2][24:16] > 335) return C_SSB;
        end
        return C_NONE;
      end

      // pattern
      if (!(spacing == 2 || spacing == 4 || spacing == 6)) return C_PATTERN;
      if (ngroup == 0) return C_PATTERN;
      if (fcc && !pair && spacing == 4) return C_PATTERN;
      if (ngroup > 1 && gstep < width) return C_PATTERN;
      if (offset + (ngroup - 1) * gstep + width > spacing) return C_PATTERN;
      for (int g = 0; g < 3; g++) if (nodata[g] && g >= ngroup) return C_PATTERN;
      if (single && (pair || fcc || dbl)) return C_PATTERN;
      if (job_type == 2 && ngroup != 1) return C_PATTERN;

      // ports
      if (rank < 1 || rank > 4) return C_PORTS;
      if (single && rank != 1) return C_PORTS;
      for (int l = 0; l < 4; l++) fields[l] = d[3][8+4*l+:4];
      for (int l = 0; l < 4; l++) begin
        if (l < rank) begin
          if (fields[l][1:0] >= ngroup) return C_PORTS;
          if (!nodata[fields[l][1:0]]) return C_PORTS;
          if (fields[l][2] && !fcc) return C_PORTS;
          if (fields[l][3] && !dbl) return C_PORTS;
          for (int m = 0; m < l; m++) if (fields[m] == fields[l]) return C_PORTS;
        end else if (fields[l] != 0) begin
          return C_PORTS;
        end
      end

      if (prb_count == 0 || prb_start + prb_count > n_prb) return C_PRB;
      if (bundle > 4) return C_BUNDLE;
      if (eqmode == 3 || kernel > 5 || tmode == 3) return C_MODE;
      if (pscale == 0) return C_SCALE;
      return C_NONE;
    endfunction

    // rs estimate symbols of a job
    static function void rs_list(desc_t d, ref int list[$]);
      bit [13:0] rs = d[1][13:0];
      bit dbl = d[2][11];
      list.delete();
      for (int l = 0; l < 14; l++) begin
        if (rs[l]) begin
          list.push_back(l);
          if (dbl) l++;
        end
      end
    endfunction

    // entries used by data symbol l, as rs indices in ascending order
    static function void entry_list(int r[$], int l, int tmode, bit extrap, ref int out[$]);
      int le[$];
      int lt[$];
      int gt[$];
      int eq_index;
      out.delete();
      eq_index = -1;
      foreach (r[i]) begin
        if (r[i] <= l) le.push_back(i);
        if (r[i] < l) lt.push_back(i);
        if (r[i] > l) gt.push_back(i);
        if (r[i] == l) eq_index = i;
      end
      if (tmode == 1) begin
        if (extrap) begin
          if (le.size() >= 2) begin
            out.push_back(le[le.size()-2]);
            out.push_back(le[le.size()-1]);
          end else if (le.size() == 1) out.push_back(le[0]);
          else out.push_back(0);
        end else if (eq_index >= 0) out.push_back(eq_index);
        else if (lt.size() > 0 && gt.size() > 0) begin
          out.push_back(lt[lt.size()-1]);
          out.push_back(gt[0]);
        end else if (lt.size() > 0) out.push_back(lt[lt.size()-1]);
        else out.push_back(0);
      end else if (tmode == 2) begin
        if (!extrap) foreach (r[i]) out.push_back(i);
        else if (le.size() > 0) foreach (le[i]) out.push_back(le[i]);
        else out.push_back(0);
      end else begin
        if (le.size() > 0) out.push_back(le[le.size()-1]);
        else out.push_back(0);
      end
    endfunction
  endclass

  // descriptor builders
  class Desc;
    static function desc_t blank();
      desc_t d;
      foreach (d[i]) d[i] = 0;
      return d;
    endfunction

    // pdsch with dmrs type 1, data allowed in rs symbols through group 1
    static function desc_t pdsch(int slot, bit [13:0] rs, bit [13:0] data, int rank = 1,
                                 int tmode = 0, bit extrap = 0, bit dbl = 0, int prb_start = 0,
                                 int prb_count = 10);
      desc_t d = blank();
      d[0] = {slot[15:0], 13'd0, 3'd0};
      d[1] = {2'd0, data, 2'd0, rs};
      // comb, spacing 2, offset 0, gstep 1, two groups, fcc, nodata group 0
      d[2] = (1 << 13) | (1 << 12) | (dbl << 11) | (2 << 9) | (1 << 7) | (0 << 4) | (2 << 1);
      d[3] = rank;
      for (int l = 0; l < rank; l++) d[3] |= ((l & 1) << 2 | ((l >> 1) & 1) << 3) << (8 + 4 * l);
      d[4] = (1 << 18) | (prb_count << 9) | prb_start;
      d[5] = 64 | ((-3 & 16'h1fff) << 16);
      d[6] = (extrap << 11) | (tmode << 8) | (2 << 4) | 0;
      d[7] = 0;
      for (int i = 0; i < 12; i++) d[8+i] = (slot * 131 + i * 7919 + 17) & 32'h7fffffff;
      return d;
    endfunction

    static function desc_t pdcch(int slot, bit [13:0] syms);
      desc_t d = blank();
      d[0] = {slot[15:0], 13'd0, 3'd1};
      d[1] = {2'd0, syms, 2'd0, syms};
      d[2] = (1 << 13) | (1 << 9) | (1 << 4) | (4 << 1);
      d[3] = 1;
      d[4] = (0 << 18) | (8 << 9) | 2;
      d[5] = 90;
      d[6] = (1 << 8) | (0 << 4) | 1;
      for (int i = 0; i < 12; i++) d[8+i] = (slot * 17 + i * 1001 + 5) & 32'h7fffffff;
      return d;
    endfunction

    static function desc_t trs(int slot, bit [13:0] rs);
      desc_t d = blank();
      d[0] = {slot[15:0], 13'd0, 3'd2};
      d[1] = {18'd0, rs};
      d[2] = (1 << 13) | (1 << 9) | (2 << 4) | (4 << 1);
      d[3] = 1;
      d[4] = (2 << 18) | (20 << 9) | 0;
      d[5] = 64;
      d[6] = 0;
      for (int i = 0; i < 12; i++) d[8+i] = (slot * 3 + i + 1);
      return d;
    endfunction

    static function desc_t ssb(int slot, int first, int kssb = 24, int nid2 = 1);
      desc_t d = blank();
      d[0] = {slot[15:0], 13'd0, 3'd3};
      d[1] = first;
      d[2] = (kssb & 12'hfff) | (nid2 << 12) | (1 << 14) | (1 << 15) | (123 << 16);
      return d;
    endfunction

    static function desc_t hold(int slot, bit [13:0] mask);
      desc_t d = blank();
      d[0] = {slot[15:0], 13'd0, 3'd4};
      d[1] = {18'd0, mask};
      return d;
    endfunction
  endclass

  // axi4-lite master with random channel timing; drives at the falling edge
  class Axil;
    virtual ctrl_if vif;
    bit fast;
    int unsigned last_hs;

    function new(virtual ctrl_if vif);
      this.vif = vif;
    endfunction

    function int pause(int most);
      return fast ? 0 : $urandom_range(0, most);
    endfunction

    task automatic idle();
      vif.s_axil_awvalid = 0;
      vif.s_axil_wvalid  = 0;
      vif.s_axil_bready  = 0;
      vif.s_axil_arvalid = 0;
      vif.s_axil_rready  = 0;
      vif.s_axil_awprot  = 0;
      vif.s_axil_arprot  = 0;
      vif.s_axil_wstrb   = 4'hf;
      vif.s_axil_awaddr  = 0;
      vif.s_axil_araddr  = 0;
      vif.s_axil_wdata   = 0;
    endtask

    task automatic write(bit [15:0] addr, bit [31:0] data, output bit [1:0] resp,
                         input bit [3:0] strb = 4'hf);
      int unsigned aw_hs;
      int unsigned w_hs;
      fork
        begin
          repeat (pause(3)) @(negedge vif.aclk);
          vif.s_axil_awaddr  = addr;
          vif.s_axil_awvalid = 1;
          forever begin
            #1;
            if (vif.s_axil_awready) break;
            @(negedge vif.aclk);
          end
          aw_hs = vif.cycle;
          @(negedge vif.aclk);
          vif.s_axil_awvalid = 0;
        end
        begin
          repeat (pause(3)) @(negedge vif.aclk);
          vif.s_axil_wdata  = data;
          vif.s_axil_wstrb  = strb;
          vif.s_axil_wvalid = 1;
          forever begin
            #1;
            if (vif.s_axil_wready) break;
            @(negedge vif.aclk);
          end
          w_hs = vif.cycle;
          @(negedge vif.aclk);
          vif.s_axil_wvalid = 0;
        end
      join
      last_hs = (aw_hs > w_hs) ? aw_hs : w_hs;
      forever begin
        vif.s_axil_bready = fast ? 1 : ($urandom_range(0, 3) != 0);
        #1;
        if (vif.s_axil_bvalid && vif.s_axil_bready) break;
        @(negedge vif.aclk);
      end
      resp = vif.s_axil_bresp;
      @(negedge vif.aclk);
      vif.s_axil_bready = 0;
    endtask

    task automatic read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
      repeat (pause(3)) @(negedge vif.aclk);
      vif.s_axil_araddr  = addr;
      vif.s_axil_arvalid = 1;
      forever begin
        #1;
        if (vif.s_axil_arready) break;
        @(negedge vif.aclk);
      end
      @(negedge vif.aclk);
      vif.s_axil_arvalid = 0;
      forever begin
        vif.s_axil_rready = fast ? 1 : ($urandom_range(0, 3) != 0);
        #1;
        if (vif.s_axil_rvalid && vif.s_axil_rready) break;
        @(negedge vif.aclk);
      end
      data = vif.s_axil_rdata;
      resp = vif.s_axil_rresp;
      @(negedge vif.aclk);
      vif.s_axil_rready = 0;
    endtask

    task automatic rd(bit [15:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
    endtask

    task automatic wr(bit [15:0] addr, bit [31:0] data);
      bit [1:0] resp;
      write(addr, data, resp);
    endtask

    // stage a descriptor and commit it
    task automatic commit(desc_t d, output bit [1:0] resp, output int tag, output int cause);
      bit [31:0] value;
      for (int i = 0; i < DESC_WORDS; i++) wr(R_DESC0 + 4 * i, d[i]);
      write(R_COMMIT, 0, resp);
      rd(R_COMMIT, value);
      tag   = value[3:0];
      cause = value[20:16];
    endtask
  endclass

  // stand-ins for fi_fft, fi_loops, fi_ls, fi_eq and fi_ssb, and the m_meas sink
  class Units;
    virtual ctrl_if vif;
    Score score;

    // unit behaviour knobs
    int ls_latency = 20;
    int eq_latency = 30;
    int ssb_latency = 40;
    bit ls_stall;
    bit eq_stall;
    bit ssb_stall;
    int meas_ready_pct = 100;

    // logs
    ls_item_t ls_log[$];
    eq_item_t eq_log[$];
    ssb_item_t ssb_log[$];
    record_t records[$];
    int unsigned ls_pending_done[$];
    bit [6:0] ls_pending_what[$];
    int unsigned eq_pending_done[$];
    bit [3:0] eq_pending_tag[$];
    int unsigned ssb_pending_done[$];
    bit [3:0] ssb_pending_tag[$];

    // reader claims on pages, as the units see them
    int page_users[NPAGE];
    int page_writing[NPAGE];
    int page_of_sym[int];
    bit dropped[int];

    // current numerology for timeline events
    int scs = 1;
    int log2 = 12;
    int n_prb = 273;
    int epoch = 0;
    int page_epoch = 0;

    function new(virtual ctrl_if vif, Score score);
      this.vif   = vif;
      this.score = score;
    endfunction

    function void clear();
      ls_log.delete();
      eq_log.delete();
      ssb_log.delete();
      records.delete();
      ls_pending_done.delete();
      ls_pending_what.delete();
      eq_pending_done.delete();
      eq_pending_tag.delete();
      eq_open.delete();
      ssb_pending_done.delete();
      ssb_pending_tag.delete();
      foreach (page_users[p]) begin
        page_users[p]   = 0;
        page_writing[p] = 0;
      end
      page_of_sym.delete();
      dropped.delete();
    endfunction

    task automatic drive_idle();
      vif.ssb_idle = 1;
      vif.eq_idle = 1;
      vif.tl_valid = 0;
      vif.tl_event = 0;
      vif.tl_boundary = 0;
      vif.tl_running = 0;
      vif.sv_index = 0;
      vif.lane_err = 0;
      vif.slip_count = 0;
      vif.insert_count = 0;
      vif.nco_phase = 0;
      vif.pwr_valid = 0;
      vif.pwr = 0;
      vif.clip_count = 0;
      vif.srch_busy = 0;
      vif.srch_done = 0;
      vif.srch_peaks = 0;
      vif.est_valid = 0;
      vif.est = 0;
      vif.cpml_sco = 0;
      vif.afc_word = 0;
      vif.tim_err = 0;
      vif.pil_cfo_valid = 0;
      vif.pil_cfo = 0;
      vif.fpt_valid = 0;
      vif.fpt_timing = 0;
      vif.pil_epoch = 0;
      vif.loops_held = 0;
      vif.page_start_valid = 0;
      vif.page_start_page = 0;
      vif.page_start_slot = 0;
      vif.page_start_sym = 0;
      vif.page_start_epoch = 0;
      vif.page_written_valid = 0;
      vif.page_written_page = 0;
      vif.page_drop_valid = 0;
      vif.page_drop_slot = 0;
      vif.page_drop_sym = 0;
      vif.page_drop_epoch = 0;
      vif.ssb_wi_ready = 0;
      vif.ssb_done_valid = 0;
      vif.ssb_done_tag = 0;
      vif.ls_wi_ready = 0;
      vif.ls_done_valid = 0;
      vif.ls_done_tag = 0;
      vif.ls_done_entry = 0;
      vif.eq_wi_ready = 0;
      vif.eq_done_valid = 0;
      vif.eq_done_tag = 0;
      vif.srch_rep_valid = 0;
      vif.srch_rep_data = 0;
      vif.lp_rep_valid = 0;
      vif.lp_rep_data = 0;
      vif.ssb_rep_valid = 0;
      vif.ssb_rep_data = 0;
      vif.ls_rep_valid = 0;
      vif.ls_rep_data = 0;
      vif.eq_rep_valid = 0;
      vif.eq_rep_data = 0;
      vif.m_meas_tready = 1;
    endtask

    function bit [`FI_TL_W-1:0] tl_word(int slot, int sym);
      bit [`FI_TL_W-1:0] e = 0;
      e[`FI_TL_START_LSB+:32] = slot * 4384 * 14 + sym * 4384;
      e[`FI_TL_CP_LSB+:10] = (sym == 0) ? 352 : 288;
      e[`FI_TL_LOG2_LSB+:4] = log2;
      e[`FI_TL_SCS_LSB] = scs;
      e[`FI_TL_SYM_LSB+:4] = sym;
      e[`FI_TL_SLOT_LSB+:16] = slot;
      e[`FI_TL_NPRB_LSB+:9] = n_prb;
      e[`FI_TL_EPOCH_LSB+:2] = epoch;
      return e;
    endfunction

    // one-cycle timeline announcement, with the boundary on symbol 13
    task automatic announce(int slot, int sym);
      vif.tl_valid = 1;
      vif.tl_event = tl_word(slot, sym);
      vif.tl_boundary = (sym == 13);
      @(negedge vif.aclk);
      vif.tl_valid = 0;
      vif.tl_boundary = 0;
    endtask

    function int lowest_free();
      for (int p = 0; p < NPAGE; p++) if (vif.page_free[p]) return p;
      return -1;
    endfunction

    // a symbol window starts: claim the lowest free page or drop
    task automatic start_symbol(int slot, int sym, output int page, input bit force_drop = 0);
      page = force_drop ? -1 : lowest_free();
      if (page >= 0) begin
        score.check(page_users[page] == 0, $sformatf(
                    "page %0d claimed while %0d readers hold it", page, page_users[page]));
        vif.page_start_valid = 1;
        vif.page_start_page = page;
        vif.page_start_slot = slot;
        vif.page_start_sym = sym;
        vif.page_start_epoch = page_epoch;
        page_writing[page] = 1;
        page_of_sym[slot*16+sym] = page;
      end else begin
        dropped[slot*16+sym] = 1;
        vif.page_drop_valid = 1;
        vif.page_drop_slot  = slot;
        vif.page_drop_sym   = sym;
        vif.page_drop_epoch = page_epoch;
      end
      @(negedge vif.aclk);
      vif.page_start_valid = 0;
      vif.page_drop_valid  = 0;
    endtask

    task automatic write_page(int page);
      vif.page_written_valid = 1;
      vif.page_written_page = page;
      page_writing[page] = 0;
      @(negedge vif.aclk);
      vif.page_written_valid = 0;
    endtask

    // a full symbol: announcement, window start, page written
    task automatic symbol(int slot, int sym, int gap = 20, bit force_drop = 0);
      int page;
      announce(slot, sym);
      repeat (gap) @(negedge vif.aclk);
      start_symbol(slot, sym, page, force_drop);
      repeat (gap) @(negedge vif.aclk);
      if (page >= 0) write_page(page);
    endtask

    task automatic slot_run(int slot, int first = 0, int last = 13, int gap = 20);
      for (int s = first; s <= last; s++) symbol(slot, s, gap);
    endtask

    // background responders
    task automatic run();
      fork
        ls_unit();
        eq_unit();
        ssb_unit();
        meas_sink();
      join_none
    endtask

    task automatic ls_unit();
      forever begin
        @(negedge vif.aclk);
        vif.ls_done_valid = 0;
        if (ls_pending_done.size() > 0 && ls_pending_done[0] <= vif.cycle) begin
          bit [6:0] what = ls_pending_what.pop_front();
          void'(ls_pending_done.pop_front());
          vif.ls_done_valid = 1;
          vif.ls_done_tag   = what[3:0];
          vif.ls_done_entry = what[6:4];
        end
        vif.ls_wi_ready = !ls_stall && ($urandom_range(0, 3) != 0);
        #1;
        if (vif.ls_wi_valid && vif.ls_wi_ready) begin
          ls_item_t item;
          item.wi = vif.ls_wi;
          item.cycle = vif.cycle;
          ls_log.push_back(item);
          ls_pending_done.push_back(vif.cycle + ls_latency + $urandom_range(0, 10));
          ls_pending_what.push_back({item.wi[`FI_LSWI_ENTRY_LSB+:3], item.wi[`FI_LSWI_TAG_LSB+:4]});
          page_users[item.wi[`FI_LSWI_PAGE0_LSB+:5]]++;
          if (item.wi[`FI_LSWI_PAGE1_LSB+:5] != item.wi[`FI_LSWI_PAGE0_LSB+:5])
            page_users[item.wi[`FI_LSWI_PAGE1_LSB+:5]]++;
        end
        if (vif.ls_done_valid) begin
          foreach (ls_log[i]) begin
            if (ls_log[i].wi[`FI_LSWI_TAG_LSB+:4] == vif.ls_done_tag &&
                ls_log[i].wi[`FI_LSWI_ENTRY_LSB+:3] == vif.ls_done_entry) begin
              page_users[ls_log[i].wi[`FI_LSWI_PAGE0_LSB+:5]]--;
              if (ls_log[i].wi[`FI_LSWI_PAGE1_LSB+:5] != ls_log[i].wi[`FI_LSWI_PAGE0_LSB+:5])
                page_users[ls_log[i].wi[`FI_LSWI_PAGE1_LSB+:5]]--;
            end
          end
        end
      end
    endtask

    int eq_open[$];

    task automatic eq_unit();
      forever begin
        @(negedge vif.aclk);
        vif.eq_done_valid = 0;
        if (eq_pending_done.size() > 0 && eq_pending_done[0] <= vif.cycle && !eq_stall) begin
          int index = eq_open.pop_front();
          void'(eq_pending_done.pop_front());
          vif.eq_done_valid = 1;
          vif.eq_done_tag   = eq_pending_tag.pop_front();
          if (eq_log[index].wi[`FI_EQWI_PVALID_LSB])
            page_users[eq_log[index].wi[`FI_EQWI_PAGE_LSB+:5]]--;
        end
        vif.eq_idle = (eq_pending_done.size() == 0);
        vif.eq_wi_ready = !eq_stall && ($urandom_range(0, 3) != 0);
        #1;
        if (vif.eq_wi_valid && vif.eq_wi_ready) begin
          eq_item_t item;
          item.wi = vif.eq_wi;
          item.cycle = vif.cycle;
          eq_log.push_back(item);
          eq_open.push_back(eq_log.size() - 1);
          eq_pending_done.push_back(vif.cycle + eq_latency + $urandom_range(0, 10));
          eq_pending_tag.push_back(item.wi[`FI_EQWI_TAG_LSB+:4]);
          if (item.wi[`FI_EQWI_PVALID_LSB]) page_users[item.wi[`FI_EQWI_PAGE_LSB+:5]]++;
        end
      end
    endtask

    task automatic ssb_unit();
      forever begin
        @(negedge vif.aclk);
        vif.ssb_done_valid = 0;
        if (ssb_pending_done.size() > 0 && ssb_pending_done[0] <= vif.cycle) begin
          bit [3:0] tag = ssb_pending_tag.pop_front();
          void'(ssb_pending_done.pop_front());
          vif.ssb_done_valid = 1;
          vif.ssb_done_tag   = tag;
          foreach (ssb_log[i]) begin
            if (ssb_log[i].wi[3:0] == tag) begin
              for (int k = 0; k < 4; k++) page_users[ssb_log[i].wi[`FI_SSBWI_PAGES_LSB+5*k+:5]]--;
            end
          end
        end
        vif.ssb_idle = (ssb_pending_done.size() == 0);
        vif.ssb_wi_ready = !ssb_stall && ($urandom_range(0, 2) != 0);
        #1;
        if (vif.ssb_wi_valid && vif.ssb_wi_ready) begin
          ssb_item_t item;
          item.wi = vif.ssb_wi;
          item.cycle = vif.cycle;
          ssb_log.push_back(item);
          ssb_pending_done.push_back(vif.cycle + ssb_latency);
          ssb_pending_tag.push_back(item.wi[3:0]);
          for (int k = 0; k < 4; k++) page_users[item.wi[`FI_SSBWI_PAGES_LSB+5*k+:5]]++;
        end
      end
    endtask

    task automatic meas_sink();
      record_t current;
      forever begin
        @(negedge vif.aclk);
        vif.m_meas_tready = ($urandom_range(0, 99) < meas_ready_pct);
        #1;
        // a reset drops the record in transfer
        if (!vif.aresetn) current.words.delete();
        if (vif.m_meas_tvalid && vif.m_meas_tready) begin
          current.words.push_back(vif.m_meas_tdata);
          if (vif.m_meas_tlast) begin
            current.cycle = vif.cycle;
            records.push_back(current);
            current.words.delete();
          end
        end
      end
    endtask

    // job records of one tag
    function int job_records(int tag, ref record_t found[$]);
      found.delete();
      foreach (records[i]) begin
        if (records[i].words[0][7:0] == 8'h01 && records[i].words[0][15:12] == tag)
          found.push_back(records[i]);
      end
      return found.size();
    endfunction
  endclass

  `include "ctrl_test.svh"

endpackage
