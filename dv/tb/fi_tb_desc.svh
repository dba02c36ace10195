// job descriptor in the staging-area layout, with the commit rules as a reference check
class fi_desc;
  rand bit [2:0] jtype;
  rand bit [15:0] slot;
  bit [15:0] rs_mask;
  bit [15:0] data_mask;
  bit pat;
  bit [2:0] spacing;
  bit [2:0] offset;
  bit [1:0] gstep;
  bit [1:0] ngroup;
  bit dbl;
  bit fcc;
  bit [2:0] nodata;
  bit [2:0] rank;
  bit [3:0] lmap[4];
  bit [8:0] prb_start;
  bit [8:0] prb_count;
  bit [2:0] bundle;
  bit [7:0] pscale;
  bit [12:0] refoff;
  bit [1:0] eqmode;
  bit perre;
  bit [2:0] kernel;
  bit [1:0] tmode;
  bit tset;
  bit extrap;
  bit [30:0] cinit[4][3];
  // ssb fields
  bit [3:0] ssb_first;
  bit [11:0] kssb;
  bit [1:0] nid2;
  bit lmax8;
  bit nid1v;
  bit [8:0] nid1;
  // raw overrides for malformed words
  bit [31:0] syms_extra;

  constraint c_type {jtype inside {[0 : 4]};}

  function new();
    slot = 0;
    syms_extra = 0;
    pscale = 8'd64;
  endfunction

  function fi_desc copy();
    fi_desc d = new;
    d.jtype = jtype;
    d.slot = slot;
    d.rs_mask = rs_mask;
    d.data_mask = data_mask;
    d.pat = pat;
    d.spacing = spacing;
    d.offset = offset;
    d.gstep = gstep;
    d.ngroup = ngroup;
    d.dbl = dbl;
    d.fcc = fcc;
    d.nodata = nodata;
    d.rank = rank;
    d.lmap = lmap;
    d.prb_start = prb_start;
    d.prb_count = prb_count;
    d.bundle = bundle;
    d.pscale = pscale;
    d.refoff = refoff;
    d.eqmode = eqmode;
    d.perre = perre;
    d.kernel = kernel;
    d.tmode = tmode;
    d.tset = tset;
    d.extrap = extrap;
    d.cinit = cinit;
    d.ssb_first = ssb_first;
    d.kssb = kssb;
    d.nid2 = nid2;
    d.lmax8 = lmax8;
    d.nid1v = nid1v;
    d.nid1 = nid1;
    d.syms_extra = syms_extra;
    return d;
  endfunction

  // pdsch dmrs of TS 38.211 clause 7.4.1.1.2, ports 1000 upward in table order, rs holds
  // the first symbol of each estimate
  function void make_pdsch(int dmrs_type, int nrank, bit two_symbols, bit [13:0] rs,
                           bit [13:0] data, int start, int count);
    jtype = `FI_JOB_PDSCH;
    rs_mask = {2'b00, two_symbols ? (rs | (rs << 1)) : rs};
    data_mask = {2'b00, data};
    pat = dmrs_type == 2;
    spacing = dmrs_type == 2 ? 3'd6 : 3'd2;
    offset = 0;
    gstep = dmrs_type == 2 ? 2'd2 : 2'd1;
    ngroup = dmrs_type == 2 ? 2'd3 : 2'd2;
    dbl = two_symbols;
    fcc = 1;
    rank = 3'(nrank);
    nodata = 0;
    for (int y = 0; y < 4; y++) begin
      int port = y;
      if (y < nrank) begin
        int g = port / 2;
        lmap[y]   = {1'b0, 1'(port % 2), 2'(g)};
        nodata[g] = 1;
      end else begin
        lmap[y] = 0;
      end
    end
    prb_start = 9'(start);
    prb_count = 9'(count);
    bundle = 0;
    pscale = 8'd64;
    refoff = 0;
    eqmode = `FI_EQ_MMSE_IRC;
    perre = 0;
    kernel = `FI_KERN_LINEAR;
    tmode = `FI_TIME_HOLD;
    tset = 0;
    extrap = 0;
    for (int i = 0; i < 4; i++) for (int g = 0; g < 3; g++) cinit[i][g] = 31'(i * 3 + g + 1);
  endfunction

  function void make_pdcch(bit [13:0] syms, int start, int count);
    make_pdsch(1, 1, 0, syms, syms, start, count);
    jtype = `FI_JOB_PDCCH;
    pat = 0;
    spacing = 4;
    offset = 1;
    gstep = 0;
    ngroup = 1;
    fcc = 0;
    nodata = 3'b001;
    lmap[0] = 0;
  endfunction

  function void make_trs(bit [13:0] syms, int start, int count);
    make_pdcch(syms, start, count);
    jtype = `FI_JOB_TRS;
    data_mask = 0;
    offset = 0;
  endfunction

  function void make_ssb(int first, int sc0, int n_id2, bit l8, bit known, int n_id1);
    jtype = `FI_JOB_SSB;
    ssb_first = 4'(first);
    kssb = 12'(sc0);
    nid2 = 2'(n_id2);
    lmax8 = l8;
    nid1v = known;
    nid1 = 9'(n_id1);
  endfunction

  function void make_hold(bit [13:0] claimed);
    jtype = `FI_JOB_HOLD;
    rs_mask = {2'b00, claimed};
    data_mask = 0;
  endfunction

  function bit [31:0] word(int n);
    case (n)
      0: return {slot, 13'd0, jtype};
      1: begin
        if (jtype == `FI_JOB_SSB) return {28'd0, ssb_first} | syms_extra;
        return {data_mask, rs_mask} | syms_extra;
      end
      2: begin
        if (jtype == `FI_JOB_SSB) return {7'd0, nid1, nid1v, lmax8, nid2, kssb};
        if (jtype == `FI_JOB_HOLD) return 0;
        return {16'd0, nodata, fcc, dbl, ngroup, gstep, offset, spacing, pat};
      end
      3: return {8'd0, lmap[3], lmap[2], lmap[1], lmap[0], 5'd0, rank};
      4: return {11'd0, bundle, prb_count, prb_start};
      5: return {3'd0, refoff, 8'd0, pscale};
      6: return {20'd0, extrap, tset, tmode, 1'b0, kernel, 1'b0, perre, eqmode};
      default: begin
        if (n >= 8 && n < 20) return {1'b0, cinit[(n-8)/3][(n-8)%3]};
        return 0;
      end
    endcase
  endfunction

  // fields of a PDSCH, PDCCH or TRS job from its 24 words
  function void from_words(bit [31:0] w[24]);
    jtype = w[0][2:0];
    slot = w[0][31:16];
    rs_mask = {2'b00, w[1][13:0]};
    data_mask = {2'b00, w[1][29:16]};
    {nodata, fcc, dbl, ngroup, gstep, offset, spacing, pat} = w[2][15:0];
    rank = w[3][2:0];
    for (int y = 0; y < 4; y++) lmap[y] = w[3][8+4*y+:4];
    {bundle, prb_count, prb_start} = w[4][20:0];
    pscale = w[5][7:0];
    refoff = w[5][28:16];
    eqmode = w[6][1:0];
    perre = w[6][2];
    kernel = w[6][6:4];
    tmode = w[6][9:8];
    tset = w[6][10];
    extrap = w[6][11];
    for (int n = 0; n < 12; n++) cinit[n/3][n%3] = w[8+n][30:0];
  endfunction

  function int width();
    return pat ? 2 : 1;
  endfunction

  function int count_bits(bit [2:0] v);
    return int'(v[0]) + int'(v[1]) + int'(v[2]);
  endfunction

  // number of rs estimates, or -1 when the pairs do not line up
  function int estimates();
    int n = 0;
    int l = 0;
    while (l < 14) begin
      if (rs_mask[l]) begin
        if (dbl) begin
          if (l == 13 || !rs_mask[l+1]) return -1;
          l += 2;
        end else begin
          l++;
        end
        n++;
      end else begin
        l++;
      end
    end
    return n;
  endfunction

  function bit data_room();
    return count_bits(nodata) * width() < int'(spacing);
  endfunction

  // data in rs symbols without room while every earlier mask rule holds
  function bit dataroom_case();
    bit [31:0] w = word(1);
    int n = estimates();
    if (!is_rs_job() || w[15:14] != 0 || w[31:30] != 0 || w[13:0] == 0) return 0;
    if (n < 1 || n > (dbl ? 2 : 4)) return 0;
    return (rs_dbl_mask() & w[29:16]) != 0 && !data_room();
  endfunction

  function bit is_rs_job();
    return jtype == `FI_JOB_PDSCH || jtype == `FI_JOB_PDCCH || jtype == `FI_JOB_TRS;
  endfunction

  // first refusal cause by the order of the rules, ignoring LATE
  function int cause(int n_prb, int tags_used);
    if (tags_used >= 16) return CAUSE_FULL;
    if (jtype > 4) return CAUSE_TYPE;

    // masks
    if (jtype == `FI_JOB_SSB) begin
      if (ssb_first > 10) return CAUSE_SYMBOLS;
    end else if (jtype == `FI_JOB_HOLD) begin
      if (word(1) [13:0] == 0) return CAUSE_SYMBOLS;
    end else begin
      bit [31:0] w = word(1);
      int n;
      if (w[15:14] != 0 || w[31:30] != 0) return CAUSE_SYMBOLS;
      if (w[13:0] == 0) return CAUSE_SYMBOLS;
      if (jtype != `FI_JOB_TRS && w[29:16] == 0) return CAUSE_SYMBOLS;
      if (jtype == `FI_JOB_TRS && w[29:16] != 0) return CAUSE_SYMBOLS;
      n = estimates();
      if (n < 1 || n > (dbl ? 2 : 4)) return CAUSE_SYMBOLS;
      if ((rs_dbl_mask() & w[29:16]) != 0 && !data_room()) return CAUSE_SYMBOLS;
    end

    if (is_rs_job()) begin
      // pattern
      if (!(spacing inside {3'd2, 3'd4, 3'd6})) return CAUSE_PATTERN;
      if (ngroup == 0) return CAUSE_PATTERN;
      if (!pat && fcc && spacing == 3'd4) return CAUSE_PATTERN;
      if (ngroup > 1 && int'(gstep) < width()) return CAUSE_PATTERN;
      if (int'(offset) + (int'(ngroup) - 1) * int'(gstep) + width() > int'(spacing))
        return CAUSE_PATTERN;
      if ((nodata >> ngroup) != 0) return CAUSE_PATTERN;
      if (jtype != `FI_JOB_PDSCH && (pat || fcc || dbl)) return CAUSE_PATTERN;
      if (jtype == `FI_JOB_TRS && ngroup != 1) return CAUSE_PATTERN;

      // ports
      if (rank < 1 || rank > 4) return CAUSE_PORTS;
      if (jtype != `FI_JOB_PDSCH && rank != 1) return CAUSE_PORTS;
      for (int y = 0; y < 4; y++) begin
        if (y < rank) begin
          if (lmap[y][1:0] >= ngroup) return CAUSE_PORTS;
          if (!nodata[lmap[y][1:0]]) return CAUSE_PORTS;
          if (lmap[y][2] && !fcc) return CAUSE_PORTS;
          if (lmap[y][3] && !dbl) return CAUSE_PORTS;
          for (int z = 0; z < y; z++) if (lmap[z] == lmap[y]) return CAUSE_PORTS;
        end else if (lmap[y] != 0) begin
          return CAUSE_PORTS;
        end
      end

      if (prb_count < 1 || int'(prb_start) + int'(prb_count) > n_prb) return CAUSE_PRB;
      if (bundle > 4) return CAUSE_BUNDLE;
      if (eqmode > 2 || kernel > 5 || tmode > 2) return CAUSE_MODE;
      if (pscale == 0) return CAUSE_SCALE;
    end

    if (jtype == `FI_JOB_SSB) begin
      if (int'(kssb) + 240 > 12 * n_prb || nid2 > 2 || (nid1v && nid1 > 335)) return CAUSE_SSB;
    end
    return CAUSE_NONE;
  endfunction

  // first symbol of every rs estimate
  function bit [13:0] first_symbols();
    bit [13:0] m = 0;
    int l = 0;
    while (l < 14) begin
      if (rs_mask[l]) begin
        m[l] = 1;
        l += dbl ? 2 : 1;
      end else begin
        l++;
      end
    end
    return m;
  endfunction

  function int rs_symbol(int i);
    bit [13:0] m = first_symbols();
    int n = 0;
    for (int l = 0; l < 14; l++) begin
      if (m[l]) begin
        if (n == i) return l;
        n++;
      end
    end
    return 0;
  endfunction

  // every symbol that carries a reference signal, second symbols of pairs included
  function bit [13:0] rs_dbl_mask();
    return rs_mask[13:0];
  endfunction

  // symbols the job needs
  function bit [13:0] needed();
    case (jtype)
      `FI_JOB_SSB: return 14'hf << ssb_first;
      `FI_JOB_HOLD: return rs_mask[13:0];
      default: return rs_dbl_mask() | data_mask[13:0];
    endcase
  endfunction

  function string describe();
    return $sformatf(
        "type %0d slot %0d rs %04h data %04h pat %0d/%0d/%0d/%0d/%0d dbl %0d fcc %0d nodata %03b rank %0d lmap %h %h %h %h prb %0d+%0d",
        jtype,
        slot,
        rs_mask,
        data_mask,
        pat,
        spacing,
        offset,
        gstep,
        ngroup,
        dbl,
        fcc,
        nodata,
        rank,
        lmap[0],
        lmap[1],
        lmap[2],
        lmap[3],
        prb_start,
        prb_count
    );
  endfunction
endclass
