`include "fi_defs.vh"

module fi_eq_ctx (
    input  wire [`FI_EQWI_W-1:0] wi,
    input  wire [ `FI_HDR_W-1:0] header,
    output wire [         137:0] ctx
);

  // work item fields
  wire [`FI_PAGE_W-1:0] wi_page;
  wire                  wi_pvalid;
  /* verilator lint_off UNUSEDSIGNAL */  // group count, double symbol, cover codes and layer map are for fi_ls
  wire [          15:0] wi_pattern;
  wire [          23:0] wi_ports;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          20:0] wi_prb;
  /* verilator lint_off UNUSEDSIGNAL */  // the frequency kernel is for fi_finterp
  wire [          11:0] wi_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           2:0] wi_nent;
  wire [           3:0] wi_entfail;
  wire                  wi_isrs;

  assign wi_page    = wi[`FI_EQWI_PAGE_LSB+:`FI_PAGE_W];
  assign wi_pvalid  = wi[`FI_EQWI_PVALID_LSB];
  assign wi_pattern = wi[`FI_EQWI_PATTERN_LSB+:`FI_EQWI_PATTERN_W];
  assign wi_ports   = wi[`FI_EQWI_PORTS_LSB+:`FI_EQWI_PORTS_W];
  assign wi_prb     = wi[`FI_EQWI_PRB_LSB+:`FI_EQWI_PRB_W];
  assign wi_mode    = wi[`FI_EQWI_MODE_LSB+:`FI_EQWI_MODE_W];
  assign wi_nent    = wi[`FI_EQWI_NENT_LSB+:3];
  assign wi_entfail = wi[`FI_EQWI_ENTFAIL_LSB+:4];
  assign wi_isrs    = wi[`FI_EQWI_ISRS_LSB];

  // antenna exponents and their alignment shifts
  reg signed [5:0] ant_exp[0:3];
  reg signed [5:0] exp_max;
  reg [6:0] exp_gap;
  reg [19:0] yshift;


  always @(*) begin : ant_exp_loop
    integer a;
    for (a = 0; a < 4; a = a + 1) begin
      ant_exp[a] = header[`FI_HDR_EXP_LSB+6*a+:6];
    end
    exp_max = ant_exp[0];
    for (a = 1; a < 4; a = a + 1) begin
      if (ant_exp[a] > exp_max) begin
        exp_max = ant_exp[a];
      end
    end
    for (a = 0; a < 4; a = a + 1) begin
      exp_gap = {exp_max[5], exp_max} - {ant_exp[a][5], ant_exp[a]};
      yshift[a*5+:5] = (exp_gap > 7'd16) ? 5'd16 : exp_gap[4:0];
    end
  end

  // data subcarriers of an RS symbol, by phase within the pattern period
  wire       pat_pair;
  wire [2:0] pat_spacing;
  wire [2:0] pat_offset;
  wire [1:0] pat_gstep;
  wire [2:0] pat_nodata;
  reg  [5:0] data_mask;
  reg  [2:0] spacing;
  reg  [4:0] position;
  reg        hit;


  assign pat_pair    = wi_pattern[`FI_D_PAT_LSB];
  assign pat_spacing = wi_pattern[`FI_D_SPACING_LSB+:`FI_D_SPACING_W];
  assign pat_offset  = wi_pattern[`FI_D_OFFSET_LSB+:`FI_D_OFFSET_W];
  assign pat_gstep   = wi_pattern[`FI_D_GSTEP_LSB+:`FI_D_GSTEP_W];
  assign pat_nodata  = wi_pattern[`FI_D_NODATA_LSB+:`FI_D_NODATA_W];

  always @(*) begin : hit_loop
    integer g;
    integer p;
    for (p = 0; p < 6; p = p + 1) begin
      hit = 1'b0;
      for (g = 0; g < 3; g = g + 1) begin
        position = {2'b00, pat_offset} + g[4:0] * {3'b000, pat_gstep};
        if (pat_nodata[g] && ((p[4:0] == position) || (pat_pair && (p[4:0] == position + 5'd1)))) begin
          hit = 1'b1;
        end
      end
      data_mask[p] = !wi_isrs || !hit;
    end
    if (!wi_isrs || (pat_spacing == 3'd0)) begin
      spacing = 3'd1;
    end else if (pat_spacing > 3'd6) begin
      spacing = 3'd6;
    end else begin
      spacing = pat_spacing;
    end
  end

  // rank, mode, failure
  reg  [2:0] rank;
  reg        entry_failed;
  wire [1:0] eq_mode;

  assign eq_mode = wi_mode[`FI_D_EQMODE_LSB+:2];

  always @(*) begin : rank_loop
    integer g;
    if (wi_ports[`FI_D_RANK_LSB+:`FI_D_RANK_W] == 3'd0) begin
      rank = 3'd1;
    end else if (wi_ports[`FI_D_RANK_LSB+:`FI_D_RANK_W] > 3'd4) begin
      rank = 3'd4;
    end else begin
      rank = wi_ports[`FI_D_RANK_LSB+:`FI_D_RANK_W];
    end
    entry_failed = 1'b0;
    for (g = 0; g < 4; g = g + 1) begin
      if ((g[2:0] < wi_nent) && wi_entfail[g]) begin
        entry_failed = 1'b1;
      end
    end
  end

  wire [`FI_TISET_W-1:0] tiset_word;

  assign tiset_word = {
    wi_prb,
    wi_mode[`FI_D_EXTRAP_LSB],
    wi_mode[`FI_D_TSET_LSB],
    wi_mode[`FI_D_TMODE_LSB+:2],
    wi[`FI_EQWI_ENTSYM_LSB+:16],
    wi[`FI_EQWI_ENT_LSB+:12],
    wi_nent,
    wi[`FI_EQWI_SYM_LSB+:4]
  };

  // context word, lowest field last, at the offsets fi_eq_ctl reads
  assign ctx = {
    wi_pvalid && (|header[`FI_HDR_CLIP_LSB+:4]),
    yshift,
    exp_max,
    tiset_word,
    data_mask,
    spacing,
    wi_prb[18+:3],
    wi_prb[9+:9],
    wi_prb[0+:9],
    (rank >= 3'd3) && !wi_mode[`FI_D_PERRE_LSB],
    eq_mode == `FI_EQ_MMSE_IRC,
    eq_mode[1],
    rank,
    wi[`FI_EQWI_LAST_LSB],
    wi[`FI_EQWI_SYM_LSB+:4],
    !wi_pvalid || entry_failed,
    wi_page,
    wi[`FI_EQWI_TAG_LSB+:4]
  };

endmodule
