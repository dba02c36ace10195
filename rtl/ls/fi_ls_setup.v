`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_ls_setup (
    input  wire                           aclk,
    input  wire                           run,
    input  wire                           wi_valid,
    output wire                           wi_ready,
    input  wire [         `FI_LSWI_W-1:0] wi,
    input  wire [`FI_NPAGE*`FI_HDR_W-1:0] page_hdr,
    input  wire                           take,
    output wire                           item_valid,
    output wire                           pilots_sent,
    output wire [          `FI_TAG_W-1:0] tag,
    output wire [        `FI_ENTRY_W-1:0] entry,
    output wire [         `FI_PAGE_W-1:0] page0,
    output wire [         `FI_PAGE_W-1:0] page1,
    output wire [          `FI_SYM_W-1:0] symbol,
    output wire                           trs,
    output wire [                   15:0] pattern,
    output wire [                   23:0] ports,
    output wire [                   20:0] prb,
    output wire [                    7:0] pscale,
    output wire [                    2:0] kernel,
    output wire [          `FI_EXP_W-1:0] common_exp,
    output wire [         `FI_GAIN_W-1:0] gain,
    output wire [                   39:0] shifts,
    output wire [                   15:0] scale_k,
    output wire [           `FI_SC_W-1:0] nsc,
    output wire [           `FI_SC_W-1:0] first_sc,
    output wire [           `FI_SC_W-1:0] first_seg_sc,
    output wire [           `FI_SC_W-1:0] seg_sc,
    output wire [                    2:0] loo,
    output wire [     `FI_HDR_TREF_W-1:0] tref,
    output wire [         `FI_SLOT_W-1:0] slot,
    output wire [        `FI_EPOCH_W-1:0] epoch,
    output wire [     `FI_FFT_LOG2_W-1:0] fft_log2,
    output wire                           scs,
    output wire                           pil_setup_valid,
    input  wire                           pil_setup_ready,
    output wire [      3*`FI_CINIT_W-1:0] pil_setup_cinit,
    output wire [                   15:0] pil_setup_start,
    output wire [                   15:0] pil_setup_pattern,
    output wire [                   23:0] pil_setup_ports,
    output wire [           `FI_SC_W-1:0] pil_setup_nsc
);

  `include "fi_ls_tbl.vh"

  localparam NANT = `FI_NANT;
  localparam NLAYER = `FI_NLAYER;

  localparam [2:0] ST_EMPTY = 3'd0;
  localparam [2:0] ST_HEADER = 3'd1;
  localparam [2:0] ST_EXPONENT = 3'd2;
  localparam [2:0] ST_SHIFT = 3'd3;
  localparam [2:0] ST_READY = 3'd4;

  reg  [              2:0] state_reg;

  // work item; the rs index and the scale word's spare bits are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   `FI_LSWI_W-1:0] wi_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [              2:0] job_type;
  wire [             12:0] refoff;
  wire [3*`FI_CINIT_W-1:0] cinit;
  wire [3*`FI_CINIT_W-1:0] cinit1;

  assign tag      = wi_reg[`FI_LSWI_TAG_LSB+:`FI_TAG_W];
  assign entry    = wi_reg[`FI_LSWI_ENTRY_LSB+:`FI_ENTRY_W];
  assign page0    = wi_reg[`FI_LSWI_PAGE0_LSB+:`FI_PAGE_W];
  assign page1    = wi_reg[`FI_LSWI_PAGE1_LSB+:`FI_PAGE_W];
  assign symbol   = wi_reg[`FI_LSWI_SYM_LSB+:`FI_SYM_W];
  assign job_type = wi_reg[`FI_LSWI_TYPE_LSB+:3];
  assign pattern  = wi_reg[`FI_LSWI_PATTERN_LSB+:16];
  assign ports    = wi_reg[`FI_LSWI_PORTS_LSB+:24];
  assign prb      = wi_reg[`FI_LSWI_PRB_LSB+:21];
  assign pscale   = wi_reg[`FI_LSWI_SCALE_LSB+:8];
  assign refoff   = wi_reg[`FI_LSWI_SCALE_LSB+16+:13];
  assign kernel   = wi_reg[`FI_LSWI_KERNEL_LSB+:3];
  assign cinit    = wi_reg[`FI_LSWI_CINIT_LSB+:3*`FI_CINIT_W];
  assign cinit1   = wi_reg[`FI_LSWI_CINIT1_LSB+:3*`FI_CINIT_W];
  assign trs      = (job_type == `FI_JOB_TRS);

  // pattern
  wire       pair;
  wire [2:0] spacing;
  wire       double_sym;
  wire       unit_pair;
  wire [1:0] length_log2;
  wire [2:0] rank;
  wire [8:0] prb_start;
  wire [8:0] prb_count;
  wire [2:0] bundle_code;

  assign pair        = pattern[`FI_PW_PAIR];
  assign spacing     = pattern[`FI_PW_SPACING_LSB+:3];
  assign double_sym  = pattern[`FI_PW_DOUBLE];
  assign unit_pair   = pair || pattern[`FI_PW_FCC];
  assign length_log2 = {1'b0, unit_pair} + {1'b0, double_sym};
  assign rank        = ports[`FI_D_RANK_LSB+:`FI_D_RANK_W];
  assign prb_start   = prb[`FI_D_PRBSTART_LSB+:9];
  assign prb_count   = prb[`FI_D_PRBCOUNT_LSB+:9];
  assign bundle_code = prb[`FI_D_BUNDLE_LSB+:3];

  // values of the work item alone
  reg     [ 2:0] members       [0:2];
  reg     [ 2:0] loo_next;
  reg     [ 3:0] per_prb;
  reg     [13:0] ref_diff;
  /* verilator lint_off UNUSEDSIGNAL */  // the pilot index wraps at 16 bits
  reg     [17:0] start_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [ 8:0] first_seg_prb;
  reg     [ 8:0] bundle_prb;
  reg     [ 8:0] bundle_mask;
  reg     [ 8:0] seg_prb;
  integer        g;
  integer        l;

  always @(*) begin
    for (g = 0; g < 3; g = g + 1) begin
      members[g] = 3'd0;
      for (l = 0; l < NLAYER; l = l + 1) begin
        if (({1'b0, rank} > l[3:0]) && (ports[`FI_D_LMAP_LSB+4*l+:2] == g[1:0])) begin
          members[g] = members[g] + 3'd1;
        end
      end
      loo_next[g] = (members[g] == (3'd1 << length_log2));
    end

    // pilots of one group per prb
    case ({
      pair, spacing
    })
      4'b0_001: per_prb = 4'd12;
      4'b0_010: per_prb = 4'd6;
      4'b0_011: per_prb = 4'd4;
      4'b0_100: per_prb = 4'd3;
      4'b0_110: per_prb = 4'd2;
      4'b1_010: per_prb = 4'd12;
      4'b1_100: per_prb = 4'd6;
      4'b1_110: per_prb = 4'd4;
      default:  per_prb = 4'd0;
    endcase
    ref_diff = {5'd0, prb_start} - {refoff[12], refoff};
    start_wide = $signed(ref_diff) * $signed({1'b0, per_prb});

    // bundles
    bundle_prb = 9'd1 << bundle_code;
    bundle_mask = bundle_prb - 9'd1;
    if (bundle_code == 3'd0) begin
      first_seg_prb = prb_count;
    end else if (bundle_prb - (prb_start & bundle_mask) < prb_count) begin
      first_seg_prb = bundle_prb - (prb_start & bundle_mask);
    end else begin
      first_seg_prb = prb_count;
    end
    seg_prb = (bundle_code == 3'd0) ? prb_count : bundle_prb;
  end

  reg [         15:0] scale_k_reg;
  reg [         15:0] start_reg;
  reg [ `FI_SC_W-1:0] nsc_reg;
  reg [ `FI_SC_W-1:0] first_sc_reg;
  reg [ `FI_SC_W-1:0] first_seg_reg;
  reg [ `FI_SC_W-1:0] seg_sc_reg;
  reg [          2:0] loo_reg;
  reg [`FI_HDR_W-1:0] hdr0_reg;
  reg [`FI_HDR_W-1:0] hdr1_reg;

  // The page headers are registered before any arithmetic, because the page select of the
  // flat header bus is a long path of its own.
  always @(posedge aclk) begin
    if (state_reg == ST_HEADER) begin
      hdr0_reg      <= page_hdr[page0*`FI_HDR_W+:`FI_HDR_W];
      hdr1_reg      <= page_hdr[page1*`FI_HDR_W+:`FI_HDR_W];
      scale_k_reg   <= ls_scale_k(pscale);
      start_reg     <= start_wide[15:0];
      nsc_reg       <= {prb_count, 3'b000} + {1'b0, prb_count, 2'b00};
      first_sc_reg  <= {prb_start, 3'b000} + {1'b0, prb_start, 2'b00};
      first_seg_reg <= {first_seg_prb, 3'b000} + {1'b0, first_seg_prb, 2'b00};
      seg_sc_reg    <= {seg_prb, 3'b000} + {1'b0, seg_prb, 2'b00};
      loo_reg       <= loo_next;
    end
  end

  // common exponent
  reg     [`FI_EXP_W-1:0] exp_max;
  reg     [`FI_EXP_W-1:0] exp_value;
  reg     [`FI_EXP_W-1:0] exp_max_reg;
  integer                 s;
  integer                 a;

  always @(*) begin
    exp_max = hdr0_reg[`FI_HDR_EXP_LSB+:`FI_EXP_W];
    for (s = 0; s < 2; s = s + 1) begin
      for (a = 0; a < NANT; a = a + 1) begin
        exp_value = (s == 0) ? hdr0_reg[`FI_HDR_EXP_LSB+`FI_EXP_W*a+:`FI_EXP_W] :
            hdr1_reg[`FI_HDR_EXP_LSB+`FI_EXP_W*a+:`FI_EXP_W];
        if (((s == 0) || double_sym) && ($signed(exp_value) > $signed(exp_max))) begin
          exp_max = exp_value;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (state_reg == ST_EXPONENT) begin
      exp_max_reg <= exp_max;
    end
  end

  // estimate gain and exponent
  reg [`FI_GAIN_W-1:0] gain_next;
  reg [`FI_GAIN_W-1:0] gain_reg;
  reg [`FI_EXP_W-1:0] estimate_exp_reg;
  wire [`FI_EXP_W:0] gain_wide;
  wire [`FI_EXP_W:0] estimate_diff;

  always @(*) begin
    if (hdr0_reg[`FI_HDR_LOG2_LSB+1+:`FI_FFT_LOG2_W-1] > 3'd3) begin
      gain_next = hdr0_reg[`FI_HDR_LOG2_LSB+1+:`FI_FFT_LOG2_W-1] - 3'd3;
    end else begin
      gain_next = {`FI_GAIN_W{1'b0}};
    end
  end

  assign gain_wide = {{(`FI_EXP_W + 1 - `FI_GAIN_W) {1'b0}}, gain_reg};
  assign estimate_diff = {exp_max_reg[`FI_EXP_W-1], exp_max_reg} - gain_wide;

  always @(posedge aclk) begin
    if (state_reg == ST_EXPONENT) begin
      gain_reg <= gain_next;
    end
    if (state_reg == ST_SHIFT) begin
      if (estimate_diff[`FI_EXP_W] != estimate_diff[`FI_EXP_W-1]) begin
        estimate_exp_reg <= {1'b1, {(`FI_EXP_W - 1) {1'b0}}};
      end else begin
        estimate_exp_reg <= estimate_diff[`FI_EXP_W-1:0];
      end
    end
  end

  // alignment shifts
  reg     [         39:0] shifts_reg;
  reg     [         39:0] shifts_next;
  reg     [`FI_EXP_W-1:0] shift_exp;
  reg     [          6:0] shift_diff;
  integer                 s_1;
  integer                 a_1;

  always @(*) begin
    for (s_1 = 0; s_1 < 2; s_1 = s_1 + 1) begin
      for (a_1 = 0; a_1 < NANT; a_1 = a_1 + 1) begin
        shift_exp = (s_1 == 0) ? hdr0_reg[`FI_HDR_EXP_LSB+`FI_EXP_W*a_1+:`FI_EXP_W] :
            hdr1_reg[`FI_HDR_EXP_LSB+`FI_EXP_W*a_1+:`FI_EXP_W];
        shift_diff = {exp_max_reg[`FI_EXP_W-1], exp_max_reg} - {shift_exp[`FI_EXP_W-1], shift_exp};
        shifts_next[20*s_1+5*a_1+:5] = (shift_diff > 7'd17) ? 5'd17 : shift_diff[4:0];
      end
    end
  end

  always @(posedge aclk) begin
    if (state_reg == ST_SHIFT) begin
      shifts_reg <= shifts_next;
    end
  end

  // item sequence
  reg pil_part_reg;
  reg pil_sent_reg;

  assign wi_ready = run && (state_reg == ST_EMPTY);

  always @(posedge aclk) begin
    if (wi_valid && wi_ready) begin
      wi_reg <= wi;
    end
  end

  always @(posedge aclk) begin
    if (!run) begin
      state_reg    <= ST_EMPTY;
      pil_part_reg <= 1'b0;
      pil_sent_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_EMPTY: begin
          if (wi_valid) begin
            state_reg    <= ST_HEADER;
            pil_part_reg <= 1'b0;
            pil_sent_reg <= 1'b0;
          end
        end
        ST_HEADER: begin
          state_reg <= ST_EXPONENT;
        end
        ST_EXPONENT: begin
          state_reg <= ST_SHIFT;
        end
        ST_SHIFT: begin
          state_reg <= ST_READY;
        end
        ST_READY: begin
          if (take) begin
            state_reg <= ST_EMPTY;
          end
        end
        default: begin
          state_reg <= ST_EMPTY;
        end
      endcase

      // a double-symbol pair sends a second setup with the second symbol's c_init
      if (pil_setup_valid && pil_setup_ready) begin
        if (double_sym && !pil_part_reg) begin
          pil_part_reg <= 1'b1;
        end else begin
          pil_sent_reg <= 1'b1;
        end
      end
    end
  end

  assign item_valid = (state_reg == ST_READY);
  assign pilots_sent = pil_sent_reg;

  assign common_exp = estimate_exp_reg;
  assign gain = gain_reg;
  assign shifts = shifts_reg;
  assign scale_k = scale_k_reg;
  assign nsc = nsc_reg;
  assign first_sc = first_sc_reg;
  assign first_seg_sc = first_seg_reg;
  assign seg_sc = seg_sc_reg;
  assign loo = loo_reg;
  assign tref = hdr0_reg[`FI_HDR_TREF_LSB+:`FI_HDR_TREF_W];
  assign slot = hdr0_reg[`FI_HDR_SLOT_LSB+:`FI_SLOT_W];
  assign epoch = hdr0_reg[`FI_HDR_EPOCH_LSB+:`FI_EPOCH_W];
  assign fft_log2 = hdr0_reg[`FI_HDR_LOG2_LSB+:`FI_FFT_LOG2_W];
  assign scs = hdr0_reg[`FI_HDR_SCS_LSB];

  // the pilot setups need only the work item, so they go out while the exponents settle
  assign pil_setup_valid   = run && (state_reg != ST_EMPTY) && (state_reg != ST_HEADER) &&
      !pil_sent_reg;
  assign pil_setup_cinit = pil_part_reg ? cinit1 : cinit;
  assign pil_setup_start = start_reg;
  assign pil_setup_pattern = pattern;
  assign pil_setup_ports = ports;
  assign pil_setup_nsc = nsc_reg;

endmodule
