`include "fi_defs.vh"

module fi_ctrl_check (
    input wire aclk,
    input wire aresetn,

    input wire [     7*32-1:0] desc,
    input wire [`FI_PRB_W-1:0] act_n_prb,

    output wire [                     4:0] cause,
    output wire [          `FI_TYPE_W-1:0] job_type,
    output wire [          `FI_SLOT_W-1:0] job_slot,
    output wire [            `FI_NSYM-1:0] need_ls,
    output wire [            `FI_NSYM-1:0] need_eq,
    output wire [            `FI_NSYM-1:0] need_ssb,
    output wire [            `FI_NSYM-1:0] need_hold,
    output wire [           `FI_SYM_W-1:0] first_sym,
    output wire [`FI_MAX_RS*`FI_SYM_W-1:0] rs_sym,
    output wire [                     2:0] rs_count,
    output wire                            rs_double,
    output wire [                     1:0] time_mode,
    output wire                            time_extrap,
    output wire [                    12:0] sc_end
);

  localparam NSYM = `FI_NSYM;
  localparam SYM_W = `FI_SYM_W;
  localparam MAX_RS = `FI_MAX_RS;
  localparam NBITS_W = 4;

  localparam [4:0] CAUSE_NONE = 5'd0;
  localparam [4:0] CAUSE_TYPE = 5'd2;
  localparam [4:0] CAUSE_SYMBOLS = 5'd3;
  localparam [4:0] CAUSE_PATTERN = 5'd4;
  localparam [4:0] CAUSE_PORTS = 5'd5;
  localparam [4:0] CAUSE_PRB = 5'd6;
  localparam [4:0] CAUSE_BUNDLE = 5'd7;
  localparam [4:0] CAUSE_MODE = 5'd8;
  localparam [4:0] CAUSE_SCALE = 5'd9;
  localparam [4:0] CAUSE_SSB = 5'd10;

  localparam [12:0] SSB_WIDTH = 13'd240;
  localparam [8:0] NID1_MAX = 9'd335;
  localparam [SYM_W-1:0] SSB_FIRST_MAX = 4'd10;
  localparam [2:0] BUNDLE_MAX = 3'd4;
  localparam [2:0] KERNEL_MAX = 3'd5;

  // descriptor words
  wire [31:0] head_word = desc[32*`FI_DW_HEAD+:32];
  wire [31:0] syms_word = desc[32*`FI_DW_SYMS+:32];
  wire [31:0] pattern_word = desc[32*`FI_DW_PATTERN+:32];
  wire [31:0] ports_word = desc[32*`FI_DW_PORTS+:32];
  wire [31:0] prb_word = desc[32*`FI_DW_PRB+:32];
  wire [31:0] scale_word = desc[32*`FI_DW_SCALE+:32];
  wire [31:0] mode_word = desc[32*`FI_DW_MODE+:32];

  // fields
  wire [`FI_TYPE_W-1:0] type_field = head_word[`FI_D_TYPE_LSB+:`FI_TYPE_W];
  wire [`FI_SLOT_W-1:0] slot_field = head_word[`FI_D_SLOT_LSB+:`FI_SLOT_W];
  wire [NSYM-1:0] rs_mask = syms_word[`FI_D_RSMASK_LSB+:NSYM];
  wire [NSYM-1:0] data_mask = syms_word[`FI_D_DATAMASK_LSB+:NSYM];
  wire [3:0] syms_spare = {syms_word[31:30], syms_word[15:14]};
  wire pat_pair = pattern_word[`FI_D_PAT_LSB];
  wire [2:0] spacing = pattern_word[`FI_D_SPACING_LSB+:`FI_D_SPACING_W];
  wire [2:0] offset = pattern_word[`FI_D_OFFSET_LSB+:`FI_D_OFFSET_W];
  wire [1:0] gstep = pattern_word[`FI_D_GSTEP_LSB+:`FI_D_GSTEP_W];
  wire [1:0] ngroup = pattern_word[`FI_D_NGROUP_LSB+:`FI_D_NGROUP_W];
  wire double_sym = pattern_word[`FI_D_DOUBLE_LSB];
  wire fcc_used = pattern_word[`FI_D_FCC_LSB];
  wire [2:0] nodata = pattern_word[`FI_D_NODATA_LSB+:`FI_D_NODATA_W];
  wire [`FI_D_RANK_W-1:0] rank = ports_word[`FI_D_RANK_LSB+:`FI_D_RANK_W];
  wire [`FI_PRB_W-1:0] prb_start = prb_word[`FI_D_PRBSTART_LSB+:`FI_PRB_W];
  wire [`FI_PRB_W-1:0] prb_count = prb_word[`FI_D_PRBCOUNT_LSB+:`FI_PRB_W];
  wire [`FI_D_BUNDLE_W-1:0] bundle = prb_word[`FI_D_BUNDLE_LSB+:`FI_D_BUNDLE_W];
  wire [`FI_D_PSCALE_W-1:0] pscale = scale_word[`FI_D_PSCALE_LSB+:`FI_D_PSCALE_W];
  wire [1:0] eq_mode = mode_word[`FI_D_EQMODE_LSB+:2];
  wire [2:0] kernel = mode_word[`FI_D_KERNEL_LSB+:3];
  wire [1:0] tmode = mode_word[`FI_D_TMODE_LSB+:2];
  wire extrap = mode_word[`FI_D_EXTRAP_LSB];
  wire [SYM_W-1:0] ssb_first = syms_word[`FI_D_SSB_FIRST_LSB+:SYM_W];
  wire [11:0] kssb = pattern_word[`FI_D_SSB_KSSB_LSB+:12];
  wire [1:0] nid2 = pattern_word[`FI_D_SSB_NID2_LSB+:2];
  wire nid1_valid = pattern_word[`FI_D_SSB_NID1V_LSB];
  wire [8:0] nid1 = pattern_word[`FI_D_SSB_NID1_LSB+:9];

  // reserved bits
  wire unused_bits = ^{head_word[15:3], pattern_word[31:25], prb_word[31:21], scale_word[31:8],
                       mode_word[31:12], mode_word[10], mode_word[7], mode_word[3:2]};

  // job classes
  wire is_pdsch = (type_field == `FI_JOB_PDSCH);
  wire is_pdcch = (type_field == `FI_JOB_PDCCH);
  wire is_trs = (type_field == `FI_JOB_TRS);
  wire is_ssb = (type_field == `FI_JOB_SSB);
  wire is_hold = (type_field == `FI_JOB_HOLD);
  wire is_rs_job = is_pdsch || is_pdcch || is_trs;
  wire single_port = is_pdcch || is_trs;

  // stage 1 registers
  reg [`FI_TYPE_W-1:0] type_reg;
  reg [`FI_SLOT_W-1:0] slot_reg;
  reg bad_type_reg;
  reg bad_symbols_reg;
  reg bad_pattern_reg;
  reg bad_ports_reg;
  reg bad_prb_reg;
  reg bad_bundle_reg;
  reg bad_mode_reg;
  reg bad_scale_reg;
  reg bad_ssb_reg;
  reg [NSYM-1:0] need_ls_reg;
  reg [NSYM-1:0] need_eq_reg;
  reg [NSYM-1:0] need_ssb_reg;
  reg [NSYM-1:0] need_hold_reg;
  reg [MAX_RS*SYM_W-1:0] rs_sym_reg;
  reg [2:0] rs_count_reg;
  reg double_reg;
  reg [1:0] tmode_reg;
  reg extrap_reg;
  reg [12:0] sc_end_reg;

  // stage 2 registers
  reg [4:0] cause_reg;
  reg [`FI_TYPE_W-1:0] type_out_reg;
  reg [`FI_SLOT_W-1:0] slot_out_reg;
  reg [NSYM-1:0] need_ls_out_reg;
  reg [NSYM-1:0] need_eq_out_reg;
  reg [NSYM-1:0] need_ssb_out_reg;
  reg [NSYM-1:0] need_hold_out_reg;
  reg [SYM_W-1:0] first_sym_reg;
  reg [MAX_RS*SYM_W-1:0] rs_sym_out_reg;
  reg [2:0] rs_count_out_reg;
  reg double_out_reg;
  reg [1:0] tmode_out_reg;
  reg extrap_out_reg;
  reg [12:0] sc_end_out_reg;

  // rs symbol positions, registered once because the prefix count is a long chain
  reg [NBITS_W-1:0] prefix_count[0:NSYM];
  reg [SYM_W-1:0] set_position[0:2*MAX_RS-1];
  reg [2*MAX_RS*SYM_W-1:0] position_reg;
  reg [NBITS_W-1:0] rs_bits_reg;
  reg [NSYM-1:0] pair_mask;
  reg [NBITS_W-1:0] rs_estimates;
  reg pairs_bad;
  reg [MAX_RS*SYM_W-1:0] rs_sym_comb;

  integer l;
  integer k;

  always @(*) begin
    prefix_count[0] = {NBITS_W{1'b0}};
    for (l = 0; l < NSYM; l = l + 1) begin
      prefix_count[l+1] = prefix_count[l] + {{(NBITS_W - 1) {1'b0}}, rs_mask[l]};
    end

    for (k = 0; k < 2 * MAX_RS; k = k + 1) begin
      set_position[k] = {SYM_W{1'b0}};
      for (l = 0; l < NSYM; l = l + 1) begin
        if (rs_mask[l] && (prefix_count[l] == k[NBITS_W-1:0])) begin
          set_position[k] = l[SYM_W-1:0];
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      position_reg <= {(2 * MAX_RS * SYM_W) {1'b0}};
      rs_bits_reg  <= {NBITS_W{1'b0}};
    end else begin
      for (k = 0; k < 2 * MAX_RS; k = k + 1) begin
        position_reg[SYM_W*k+:SYM_W] <= set_position[k];
      end
      rs_bits_reg <= prefix_count[NSYM];
    end
  end

  // a pair is the k-th and (k+1)-th set bit with k even, adjacent
  always @(*) begin
    pair_mask = {NSYM{1'b0}};
    for (k = 0; k < MAX_RS; k = k + 1) begin
      if ((2 * k) < rs_bits_reg) begin
        pair_mask = pair_mask | ({{(NSYM - 1) {1'b0}}, 1'b1} << position_reg[SYM_W*2*k+:SYM_W]);
        pair_mask = pair_mask | ({{(NSYM - 1) {1'b0}}, 1'b1} << (position_reg[SYM_W*2*k+:SYM_W] + 1'b1));
      end
    end
    pairs_bad = rs_bits_reg[0] || (rs_bits_reg > (2 * MAX_RS)) || (pair_mask != rs_mask);
    rs_estimates = double_sym ? {1'b0, rs_bits_reg[NBITS_W-1:1]} : rs_bits_reg;

    for (k = 0; k < MAX_RS; k = k + 1) begin
      rs_sym_comb[SYM_W*k+:SYM_W] = double_sym ? position_reg[SYM_W*2*k+:SYM_W] :
          position_reg[SYM_W*k+:SYM_W];
    end
  end

  // pattern geometry
  wire [2:0] group_width = pat_pair ? 3'd2 : 3'd1;
  wire [3:0] group_span = {2'b00, ngroup - 2'd1} * {2'b00, gstep};
  wire [4:0] pattern_end = {2'b00, offset} + {1'b0, group_span} + {2'b00, group_width};
  wire [1:0] nodata_count = {1'b0, nodata[0]} + {1'b0, nodata[1]} + {1'b0, nodata[2]};
  wire [2:0] nodata_width = pat_pair ? {nodata_count, 1'b0} : {1'b0, nodata_count};
  wire [2:0] ngroup_mask = (ngroup == 2'd1) ? 3'b001 : (ngroup == 2'd2) ? 3'b011 : 3'b111;
  wire spacing_ok = (spacing == 3'd2) || (spacing == 3'd4) || (spacing == 3'd6);
  wire overlap = |(rs_mask & data_mask);

  // comb with fcc spans twice the period, which must still divide 12
  wire fcc_span_bad = fcc_used && !pat_pair && (spacing == 3'd4);

  wire pattern_bad = !spacing_ok || (ngroup == 2'd0) || fcc_span_bad ||
      ((ngroup > 2'd1) && ({1'b0, gstep} < group_width)) || (pattern_end > {2'b00, spacing}) ||
      |(nodata & ~ngroup_mask) || (single_port && (pat_pair || fcc_used || double_sym)) ||
      (is_trs && (ngroup != 2'd1));

  // port map
  reg ports_bad;
  reg [3:0] layer_field[0:`FI_NLAYER-1];
  integer a;
  integer b;

  always @(*) begin
    ports_bad = (rank == 3'd0) || (rank > 3'd4) || (single_port && (rank != 3'd1));
    for (a = 0; a < `FI_NLAYER; a = a + 1) begin
      layer_field[a] = ports_word[`FI_D_LMAP_LSB+`FI_D_LMAP_W*a+:`FI_D_LMAP_W];
    end
    for (a = 0; a < `FI_NLAYER; a = a + 1) begin
      if (a < rank) begin
        if ((layer_field[a][1:0] >= ngroup) || !nodata[layer_field[a][1:0]] ||
            (layer_field[a][2] && !fcc_used) || (layer_field[a][3] && !double_sym)) begin
          ports_bad = 1'b1;
        end
        for (b = 0; b < a; b = b + 1) begin
          if (layer_field[a] == layer_field[b]) begin
            ports_bad = 1'b1;
          end
        end
      end else if (layer_field[a] != 4'd0) begin
        ports_bad = 1'b1;
      end
    end
  end

  // ranges
  wire [`FI_PRB_W:0] prb_end = {1'b0, prb_start} + {1'b0, prb_count};
  wire [12:0] prb_end_sc = {prb_end, 3'b000} + {1'b0, prb_end, 2'b00};
  wire [12:0] carrier_sc = {1'b0, act_n_prb, 3'b000} + {2'b00, act_n_prb, 2'b00};
  wire [12:0] ssb_end_sc = {1'b0, kssb} + SSB_WIDTH;

  wire symbols_bad = (is_rs_job && ((syms_spare != 4'd0) || (rs_mask == {NSYM{1'b0}}) ||
      (is_trs && (data_mask != {NSYM{1'b0}})) || (!is_trs && (data_mask == {NSYM{1'b0}})) ||
      (double_sym && pairs_bad) || (rs_estimates == {NBITS_W{1'b0}}) ||
      (rs_estimates > MAX_RS) || (double_sym && (rs_estimates > (MAX_RS / 2))) ||
      (overlap && (nodata_width >= spacing)))) ||
      (is_ssb && (ssb_first > SSB_FIRST_MAX)) ||
      (is_hold && (rs_mask == {NSYM{1'b0}}));

  wire prb_bad = (prb_count == {`FI_PRB_W{1'b0}}) || (prb_end > {1'b0, act_n_prb});
  wire mode_bad = (eq_mode == 2'd3) || (kernel > KERNEL_MAX) || (tmode == 2'd3);
  wire ssb_bad = (ssb_end_sc > carrier_sc) || (nid2 > 2'd2) || (nid1_valid && (nid1 > NID1_MAX));

  // stage 1
  always @(posedge aclk) begin
    if (!aresetn) begin
      type_reg        <= {`FI_TYPE_W{1'b0}};
      slot_reg        <= {`FI_SLOT_W{1'b0}};
      bad_type_reg    <= 1'b0;
      bad_symbols_reg <= 1'b0;
      bad_pattern_reg <= 1'b0;
      bad_ports_reg   <= 1'b0;
      bad_prb_reg     <= 1'b0;
      bad_bundle_reg  <= 1'b0;
      bad_mode_reg    <= 1'b0;
      bad_scale_reg   <= 1'b0;
      bad_ssb_reg     <= 1'b0;
      need_ls_reg     <= {NSYM{1'b0}};
      need_eq_reg     <= {NSYM{1'b0}};
      need_ssb_reg    <= {NSYM{1'b0}};
      need_hold_reg   <= {NSYM{1'b0}};
      rs_sym_reg      <= {(MAX_RS * SYM_W) {1'b0}};
      rs_count_reg    <= 3'd0;
      double_reg      <= 1'b0;
      tmode_reg       <= 2'd0;
      extrap_reg      <= 1'b0;
      sc_end_reg      <= 13'd0;
    end else begin
      type_reg        <= type_field;
      slot_reg        <= slot_field;
      bad_type_reg    <= !(is_rs_job || is_ssb || is_hold);
      bad_symbols_reg <= symbols_bad;
      bad_pattern_reg <= is_rs_job && pattern_bad;
      bad_ports_reg   <= is_rs_job && ports_bad;
      bad_prb_reg     <= is_rs_job && prb_bad;
      bad_bundle_reg  <= is_rs_job && (bundle > BUNDLE_MAX);
      bad_mode_reg    <= is_rs_job && mode_bad;
      bad_scale_reg   <= is_rs_job && (pscale == {`FI_D_PSCALE_W{1'b0}});
      bad_ssb_reg     <= is_ssb && ssb_bad;
      need_ls_reg     <= is_rs_job ? rs_mask : {NSYM{1'b0}};
      need_eq_reg     <= (is_pdsch || is_pdcch) ? data_mask : {NSYM{1'b0}};
      need_ssb_reg    <= is_ssb ? ({{(NSYM - 4) {1'b0}}, 4'hf} << ssb_first) : {NSYM{1'b0}};
      need_hold_reg   <= is_hold ? rs_mask : {NSYM{1'b0}};
      rs_sym_reg      <= rs_sym_comb;
      rs_count_reg    <= (rs_estimates > MAX_RS) ? 3'd0 : rs_estimates[2:0];
      double_reg      <= double_sym;
      tmode_reg       <= tmode;
      extrap_reg      <= extrap;
      sc_end_reg      <= is_ssb ? ssb_end_sc : is_rs_job ? prb_end_sc : 13'd0;
    end
  end

  // stage 2, first failing cause in table order
  reg [4:0] cause_comb;
  reg [SYM_W-1:0] first_comb;
  wire [NSYM-1:0] need_all = need_ls_reg | need_eq_reg | need_ssb_reg | need_hold_reg;

  always @(*) begin
    if (bad_type_reg) begin
      cause_comb = CAUSE_TYPE;
    end else if (bad_symbols_reg) begin
      cause_comb = CAUSE_SYMBOLS;
    end else if (bad_pattern_reg) begin
      cause_comb = CAUSE_PATTERN;
    end else if (bad_ports_reg) begin
      cause_comb = CAUSE_PORTS;
    end else if (bad_prb_reg) begin
      cause_comb = CAUSE_PRB;
    end else if (bad_bundle_reg) begin
      cause_comb = CAUSE_BUNDLE;
    end else if (bad_mode_reg) begin
      cause_comb = CAUSE_MODE;
    end else if (bad_scale_reg) begin
      cause_comb = CAUSE_SCALE;
    end else if (bad_ssb_reg) begin
      cause_comb = CAUSE_SSB;
    end else begin
      cause_comb = CAUSE_NONE;
    end

    first_comb = {SYM_W{1'b0}};
    for (l = NSYM - 1; l >= 0; l = l - 1) begin
      if (need_all[l]) begin
        first_comb = l[SYM_W-1:0];
      end
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      cause_reg         <= CAUSE_NONE;
      type_out_reg      <= {`FI_TYPE_W{1'b0}};
      slot_out_reg      <= {`FI_SLOT_W{1'b0}};
      need_ls_out_reg   <= {NSYM{1'b0}};
      need_eq_out_reg   <= {NSYM{1'b0}};
      need_ssb_out_reg  <= {NSYM{1'b0}};
      need_hold_out_reg <= {NSYM{1'b0}};
      first_sym_reg     <= {SYM_W{1'b0}};
      rs_sym_out_reg    <= {(MAX_RS * SYM_W) {1'b0}};
      rs_count_out_reg  <= 3'd0;
      double_out_reg    <= 1'b0;
      tmode_out_reg     <= 2'd0;
      extrap_out_reg    <= 1'b0;
      sc_end_out_reg    <= 13'd0;
    end else begin
      cause_reg         <= cause_comb;
      type_out_reg      <= type_reg;
      slot_out_reg      <= slot_reg;
      need_ls_out_reg   <= need_ls_reg;
      need_eq_out_reg   <= need_eq_reg;
      need_ssb_out_reg  <= need_ssb_reg;
      need_hold_out_reg <= need_hold_reg;
      first_sym_reg     <= first_comb;
      rs_sym_out_reg    <= rs_sym_reg;
      rs_count_out_reg  <= rs_count_reg;
      double_out_reg    <= double_reg;
      tmode_out_reg     <= tmode_reg;
      extrap_out_reg    <= extrap_reg;
      sc_end_out_reg    <= sc_end_reg;
    end
  end

  assign cause = cause_reg;
  assign job_type = type_out_reg;
  assign job_slot = slot_out_reg;
  assign need_ls = need_ls_out_reg;
  assign need_eq = need_eq_out_reg;
  assign need_ssb = need_ssb_out_reg;
  assign need_hold = need_hold_out_reg;
  assign first_sym = first_sym_reg;
  assign rs_sym = rs_sym_out_reg;
  assign rs_count = rs_count_out_reg;
  assign rs_double = double_out_reg;
  assign time_mode = tmode_out_reg;
  assign time_extrap = extrap_out_reg;
  assign sc_end = sc_end_out_reg;

endmodule
