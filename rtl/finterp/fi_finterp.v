`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_finterp (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            flush,
    input  wire                            coef_valid,
    input  wire [     `FI_COEF_ADDR_W-1:0] coef_addr,
    /* verilator lint_off UNUSEDSIGNAL */  // coefficients are 16 bits
    input  wire [     `FI_COEF_DATA_W-1:0] coef_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                            comb_valid,
    output wire                            comb_ready,
    input  wire [`FI_NLINK*`FI_CPLX_W-1:0] comb_data,
    input  wire                            comb_first,
    /* verilator lint_off UNUSEDSIGNAL */  // only the group is carried
    input  wire [                    31:0] comb_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            row_valid,
    input  wire                            row_ready,
    output wire [         `FI_ENTRY_W-1:0] row_entry,
    output wire [            `FI_SC_W-1:0] row_sc,
    output wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h,
    output wire                            row_last,
    output wire [`FI_NLAYER*`FI_EXP_W-1:0] row_exp,
    output wire [        `FI_RSCALE_W-1:0] row_rscale
);

  localparam NANT = `FI_NANT;
  localparam NLAYER = `FI_NLAYER;
  localparam NGROUP = 3;
  localparam NTAP = 4;
  localparam SLOTS = 8;
  localparam LINK_W = NANT * `FI_CPLX_W;
  localparam ROW_W = `FI_NLINK * `FI_CPLX_W;
  localparam UNIT_W = 11;
  localparam OUT_LOG2 = 4;
  localparam OUT_W = ROW_W + `FI_SC_W + 1;
  localparam DEPTH = 7;

  localparam [2:0] EFF_HOLD = 3'd0;
  localparam [2:0] EFF_LINEAR = 3'd1;
  localparam [2:0] EFF_SECOND = 3'd2;
  localparam [2:0] EFF_CUBIC = 3'd3;
  localparam [2:0] EFF_PARABOLIC = 3'd4;
  localparam [2:0] EFF_SET_A = 3'd5;
  localparam [2:0] EFF_SET_B = 3'd6;

  `include "fi_finterp_tbl.vh"

  wire run;

  assign run = aresetn && !flush;

  // loaded coefficient sets
  reg  [2*96*16-1:0] set_taps_reg;
  reg  [ 2*9*16-1:0] set_bias_reg;
  wire [       10:0] coef_local;

  assign coef_local = coef_addr[10:0];

  always @(posedge aclk) begin
    if (!aresetn) begin
      set_taps_reg <= {2 * 96 * 16{1'b0}};
      set_bias_reg <= {2 * 9 * 16{1'b0}};
    end else if (coef_valid && !coef_addr[11] && (coef_local[10:9] == 2'b00)) begin
      if (coef_local[7:0] < 8'd96) begin
        set_taps_reg[16*(96*coef_local[8]+coef_local[7:0])+:16] <= coef_data[15:0];
      end else if ((coef_local[7:0] >= 8'd128) && (coef_local[7:0] < 8'd137)) begin
        set_bias_reg[16*(9*coef_local[8]+coef_local[7:0]-128)+:16] <= coef_data[15:0];
      end
    end
  end

  // job header
  reg                    job_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the no-data and group count bits are not needed here
  reg  [           15:0] pattern_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [           23:0] ports_reg;
  reg  [           20:0] prb_reg;
  reg  [            2:0] kernel_reg;
  reg  [`FI_ENTRY_W-1:0] entry_reg;
  reg  [  `FI_EXP_W-1:0] exp_reg;
  reg  [`FI_SLOPE_W-1:0] slope_reg;

  wire                   hdr_fire;
  wire                   unit_fire;

  // decoded header
  wire                   pair;
  wire [            2:0] spacing;
  wire [            2:0] offset;
  wire [            1:0] gstep;
  wire                   double_sym;
  wire                   fcc;
  wire [            2:0] rank;
  wire [            3:0] span;
  wire [            4:0] span2;
  wire [            3:0] step24;
  wire [            8:0] prb_start;
  wire [            8:0] prb_count;
  wire [            2:0] bundle_code;
  wire [            1:0] length_log2;
  wire [   `FI_SC_W-1:0] nsc;

  assign pair        = pattern_reg[`FI_PW_PAIR];
  assign spacing     = pattern_reg[`FI_PW_SPACING_LSB+:3];
  assign offset      = pattern_reg[`FI_PW_OFFSET_LSB+:3];
  assign gstep       = pattern_reg[`FI_PW_GSTEP_LSB+:2];
  assign double_sym  = pattern_reg[`FI_PW_DOUBLE];
  assign fcc         = pattern_reg[`FI_PW_FCC];
  assign rank        = ports_reg[`FI_D_RANK_LSB+:`FI_D_RANK_W];
  assign span        = (fcc && !pair) ? {spacing, 1'b0} : {1'b0, spacing};
  assign span2       = {span, 1'b0};
  assign prb_start   = prb_reg[`FI_D_PRBSTART_LSB+:9];
  assign prb_count   = prb_reg[`FI_D_PRBCOUNT_LSB+:9];
  assign bundle_code = prb_reg[`FI_D_BUNDLE_LSB+:3];
  assign length_log2 = {1'b0, pair || fcc} + {1'b0, double_sym};
  assign nsc         = {prb_count, 3'b000} + {1'b0, prb_count, 2'b00};

  reg     [             3:0] step24_value;
  reg     [    NGROUP*5-1:0] origin;
  reg     [    NLAYER*2-1:0] layer_group;
  reg     [      NLAYER-1:0] layer_on;
  reg     [      NGROUP-1:0] group_used;
  reg     [             2:0] members       [0:NGROUP-1];
  reg     [             3:0] first_pilot;
  reg     [             1:0] offset_class;
  reg     [             1:0] ratio         [0:NGROUP-1];
  reg     [`FI_RSCALE_W-1:0] rscale;
  reg     [             8:0] bundle_prb;
  reg     [             8:0] first_seg_prb;
  integer                    g;
  integer                    g_1;
  integer                    g_2;
  integer                    g_3;
  integer                    g_4;
  integer                    g_5;
  integer                    l_1;
  integer                    l_2;
  integer                    l_3;
  integer                    l_4;
  integer                    l_5;
  integer                    t_1;
  integer                    t_2;
  integer                    v_1;
  integer                    v_2;
  integer                    k_1;
  integer                    l;

  always @(*) begin
    case (span)
      4'd1: step24_value = 4'd12;
      4'd2: step24_value = 4'd6;
      4'd3: step24_value = 4'd4;
      4'd4: step24_value = 4'd3;
      4'd6: step24_value = 4'd2;
      default: step24_value = 4'd1;
    endcase

    for (g = 0; g < NGROUP; g = g + 1) begin
      first_pilot = {1'b0, offset} + g[3:0] * {2'b00, gstep};
      if (pair) begin
        origin[5*g+:5] = {first_pilot, 1'b1};
      end else if (fcc) begin
        origin[5*g+:5] = {first_pilot, 1'b0} + {2'b00, spacing};
      end else begin
        origin[5*g+:5] = {first_pilot, 1'b0};
      end
      members[g] = 3'd0;
    end

    for (l = 0; l < NLAYER; l = l + 1) begin
      layer_group[2*l+:2] = ports_reg[`FI_D_LMAP_LSB+4*l+:2];
      layer_on[l] = ({1'b0, rank} > l[3:0]);
    end
    for (g = 0; g < NGROUP; g = g + 1) begin
      for (l = 0; l < NLAYER; l = l + 1) begin
        if (layer_on[l] && (layer_group[2*l+:2] == g[1:0])) begin
          members[g] = members[g] + 3'd1;
        end
      end
      group_used[g] = (members[g] != 3'd0);
    end

    if (pair) begin
      offset_class = (spacing == 3'd2) ? 2'd1 : (spacing == 3'd4) ? 2'd2 : 2'd3;
    end else if (fcc) begin
      offset_class = 2'd1;
    end else begin
      offset_class = 2'd0;
    end

    // smoothed-route residual scale per group
    for (g = 0; g < NGROUP; g = g + 1) begin
      ratio[g] = (length_log2 == 2'd2) ? members[g][1:0] - 2'd1 : 2'd1;
      rscale[16*g+:16] = 16'd0;
      if (group_used[g] && (members[g] != (3'd1 << length_log2))) begin
        if (kernel_reg[2] && (offset_class != 2'd0)) begin
          rscale[16*g+:16] = set_bias_reg[16*bias_index(kernel_reg[0], offset_class, ratio[g])+:16];
        end else if (kernel_reg[2]) begin
          rscale[16*g+:16] = finterp_bias(2'd0, 2'd0, ratio[g]);
        end else begin
          rscale[16*g+:16] = finterp_bias(kernel_reg[1:0], offset_class, ratio[g]);
        end
      end
    end

    bundle_prb = 9'd1 << bundle_code;
    if (bundle_code == 3'd0) begin
      first_seg_prb = prb_count;
    end else if (bundle_prb - (prb_start & (bundle_prb - 9'd1)) < prb_count) begin
      first_seg_prb = bundle_prb - (prb_start & (bundle_prb - 9'd1));
    end else begin
      first_seg_prb = prb_count;
    end
  end

  assign step24 = step24_value;

  // position of a loaded bias scale: set, offset class 1 .. 3, rho code
  function automatic [4:0] bias_index;
    input set;
    input [1:0] offset_class_value;
    input [1:0] ratio_value;
    begin
      bias_index = (set ? 5'd9 : 5'd0) + ({3'd0, offset_class_value} - 5'd1) * 5'd3 +
          {3'd0, ratio_value};
    end
  endfunction

  function automatic [UNIT_W-1:0] units_of;
    input [8:0] prbs;
    input [3:0] per_prb;
    begin
      case (per_prb)
        4'd6: units_of = {prbs, 2'b00} + {1'b0, prbs, 1'b0};
        4'd4: units_of = {prbs, 2'b00};
        4'd3: units_of = {1'b0, prbs, 1'b0} + {2'b00, prbs};
        4'd2: units_of = {1'b0, prbs, 1'b0};
        default: units_of = {2'b00, prbs};
      endcase
    end
  endfunction

  // stage a plan and valid bits, declared ahead of their first use
  reg [NGROUP*UNIT_W-1:0] a_first_reg;
  reg [        DEPTH-1:0] valid_reg;

  // output sequencer, one output ahead of the registered plan
  reg                     seq_active_reg;
  reg [     `FI_SC_W-1:0] seq_index_reg;
  reg [     `FI_SC_W-1:0] seg_left_reg;
  reg [              8:0] prb_left_reg;
  reg [       UNIT_W-1:0] seg_unit0_reg;
  reg [       UNIT_W-1:0] seg_units_reg;
  reg [    NGROUP*12-1:0] m_reg;
  reg [     NGROUP*5-1:0] t_reg;
  reg [  `FI_SLOPE_W-1:0] phase_reg;
  reg [NGROUP*UNIT_W-1:0] recv_reg;

  // plan of the sequencer's output, per group
  reg [     NGROUP*3-1:0] plan_eff;
  reg [     NGROUP*7-1:0] plan_pos;
  reg [NGROUP*UNIT_W-1:0] plan_first;
  reg [NGROUP*UNIT_W-1:0] plan_needed;
  reg [             11:0] mloc;
  reg [              7:0] mu24;
  reg [             11:0] count;
  /* verilator lint_off UNUSEDSIGNAL */  // the top bits are only an intermediate sign
  reg [             11:0] first_local;
  reg [              7:0] x24;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [              2:0] eff;
  reg [              2:0] taps;
  reg [       UNIT_W-1:0] needed;

  always @(*) begin
    for (g_1 = 0; g_1 < NGROUP; g_1 = g_1 + 1) begin
      mloc  = m_reg[12*g_1+:12] - {1'b0, seg_unit0_reg};
      mu24  = t_reg[5*g_1+:5] * step24;
      count = {1'b0, seg_units_reg};
      if (count == 12'd1) begin
        eff         = EFF_HOLD;
        first_local = 12'd0;
        x24         = 8'd0;
      end else if (mloc[11]) begin
        eff         = EFF_LINEAR;
        first_local = 12'd0;
        x24         = mu24 - 8'd24;
      end else if (mloc >= count - 12'd1) begin
        eff         = EFF_LINEAR;
        first_local = count - 12'd2;
        x24         = mu24 + 8'd24;
      end else if ((kernel_reg == 3'd0) || (count == 12'd2)) begin
        eff         = EFF_LINEAR;
        first_local = mloc;
        x24         = mu24;
      end else if ((kernel_reg == 3'd1) || (count == 12'd3) || (mloc == 12'd0) ||
                   (mloc == count - 12'd2)) begin
        eff = EFF_SECOND;
        if (mloc > count - 12'd3) begin
          first_local = count - 12'd3;
          x24         = mu24 + 8'd24;
        end else begin
          first_local = mloc;
          x24         = mu24;
        end
      end else begin
        eff         = (kernel_reg == 3'd2) ? EFF_CUBIC : (kernel_reg == 3'd3) ? EFF_PARABOLIC :
            (kernel_reg == 3'd4) ? EFF_SET_A : EFF_SET_B;
        first_local = mloc - 12'd1;
        x24 = mu24;
      end
      case (eff)
        EFF_HOLD: taps = 3'd1;
        EFF_LINEAR: taps = 3'd2;
        EFF_SECOND: taps = 3'd3;
        default: taps = 3'd4;
      endcase
      plan_eff[3*g_1+:3] = eff;
      plan_pos[7*g_1+:7] = x24[6:0] + 7'd24;
      plan_first[UNIT_W*g_1+:UNIT_W] = seg_unit0_reg + first_local[UNIT_W-1:0];
      needed = seg_unit0_reg + first_local[UNIT_W-1:0] + {{(UNIT_W - 3) {1'b0}}, taps};
      plan_needed[UNIT_W*g_1+:UNIT_W] = needed;
    end
  end

  // The plan of the next output is registered and reloaded in the cycle it issues, which keeps
  // the plan arithmetic off the issue path.
  reg                     plan_valid_reg;
  reg [     NGROUP*3-1:0] plan_eff_reg;
  reg [     NGROUP*7-1:0] plan_pos_reg;
  reg [NGROUP*UNIT_W-1:0] plan_first_reg;
  reg [NGROUP*UNIT_W-1:0] plan_needed_reg;
  reg                     plan_last_reg;
  reg [     `FI_SC_W-1:0] plan_sc_reg;
  reg [              9:0] plan_phase_reg;
  reg [       NGROUP-1:0] plan_ready;

  always @(*) begin
    for (g_1 = 0; g_1 < NGROUP; g_1 = g_1 + 1) begin
      plan_ready[g_1] = !group_used[g_1] ||
          (recv_reg[UNIT_W*g_1+:UNIT_W] >= plan_needed_reg[UNIT_W*g_1+:UNIT_W]);
    end
  end

  // credits for the output fifo
  wire [OUT_LOG2:0] out_count;
  reg  [OUT_LOG2:0] flight_reg;
  wire              issue;
  wire              load;
  wire              out_push;

  assign issue = plan_valid_reg && (&plan_ready) && ((out_count + flight_reg) < (1 << OUT_LOG2));
  assign load  = seq_active_reg && (!plan_valid_reg || issue);

  // input side
  wire [1:0] unit_group;
  reg        unit_space;

  assign unit_group = comb_ctrl[1:0];

  // a slot is free once neither the registered plan nor the plan in stage a reads it
  reg [UNIT_W-1:0] window_base;

  always @(*) begin
    unit_space  = 1'b0;
    window_base = {UNIT_W{1'b0}};
    for (g_2 = 0; g_2 < NGROUP; g_2 = g_2 + 1) begin
      if (unit_group == g_2[1:0]) begin
        window_base = valid_reg[0] ? a_first_reg[UNIT_W*g_2+:UNIT_W] :
            plan_first_reg[UNIT_W*g_2+:UNIT_W];
        unit_space = (recv_reg[UNIT_W*g_2+:UNIT_W] - window_base) < SLOTS;
      end
    end
  end

  assign hdr_fire   = run && comb_valid && comb_first && !job_reg;
  assign unit_fire  = run && comb_valid && !comb_first && job_reg && unit_space;
  assign comb_ready = run && (hdr_fire || unit_fire);

  // unit windows, eight units per layer
  reg [LINK_W-1:0] window_reg[0:NLAYER*SLOTS-1];

  always @(posedge aclk) begin
    for (l_1 = 0; l_1 < NLAYER; l_1 = l_1 + 1) begin
      if (unit_fire && (layer_group[2*l_1+:2] == unit_group)) begin
        window_reg[{l_1[1:0], recv_reg[UNIT_W*unit_group+:3]}] <= comb_data[LINK_W*l_1+:LINK_W];
      end
    end
  end

  // header and sequencer state
  wire                 out_last;
  reg  [NGROUP*12-1:0] m_next;
  reg  [ NGROUP*5-1:0] t_next;
  reg  [          4:0] t_step;

  assign out_last = (seq_index_reg == nsc - 1'b1);

  always @(*) begin
    for (g_3 = 0; g_3 < NGROUP; g_3 = g_3 + 1) begin
      t_step = t_reg[5*g_3+:5] + 5'd2;
      if (t_step >= span2) begin
        t_next[5*g_3+:5]   = t_step - span2;
        m_next[12*g_3+:12] = m_reg[12*g_3+:12] + 12'd1;
      end else begin
        t_next[5*g_3+:5]   = t_step;
        m_next[12*g_3+:12] = m_reg[12*g_3+:12];
      end
    end
  end

  always @(posedge aclk) begin
    if (hdr_fire) begin
      pattern_reg <= comb_data[`FI_CH_PATTERN_LSB+:16];
      ports_reg   <= comb_data[`FI_CH_PORTS_LSB+:24];
      prb_reg     <= comb_data[`FI_CH_PRB_LSB+:21];
      kernel_reg  <= comb_data[`FI_CH_KERNEL_LSB+:3];
      entry_reg   <= comb_data[`FI_CH_ENTRY_LSB+:3];
      exp_reg     <= comb_data[`FI_CH_EXP_LSB+:`FI_EXP_W];
      slope_reg   <= comb_data[`FI_CH_SLOPE_LSB+:`FI_SLOPE_W];
    end
  end

  reg hdr_load_reg;

  always @(posedge aclk) begin
    if (!run) begin
      job_reg        <= 1'b0;
      hdr_load_reg   <= 1'b0;
      seq_active_reg <= 1'b0;
      seq_index_reg  <= {`FI_SC_W{1'b0}};
      plan_valid_reg <= 1'b0;
      plan_last_reg  <= 1'b0;
      plan_first_reg <= {NGROUP * UNIT_W{1'b0}};
      seg_left_reg   <= {`FI_SC_W{1'b0}};
      prb_left_reg   <= 9'd0;
      seg_unit0_reg  <= {UNIT_W{1'b0}};
      seg_units_reg  <= {UNIT_W{1'b0}};
      m_reg          <= {NGROUP * 12{1'b0}};
      t_reg          <= {NGROUP * 5{1'b0}};
      phase_reg      <= {`FI_SLOPE_W{1'b0}};
      recv_reg       <= {NGROUP * UNIT_W{1'b0}};
    end else begin
      hdr_load_reg <= hdr_fire;

      if (hdr_fire) begin
        job_reg        <= 1'b1;
        recv_reg       <= {NGROUP * UNIT_W{1'b0}};
        plan_first_reg <= {NGROUP * UNIT_W{1'b0}};
      end

      // the decoded header is ready one cycle after the header beat
      if (hdr_load_reg) begin
        seq_active_reg <= 1'b1;
        seq_index_reg  <= {`FI_SC_W{1'b0}};
        seg_left_reg   <= {first_seg_prb, 3'b000} + {1'b0, first_seg_prb, 2'b00};
        prb_left_reg   <= prb_count - first_seg_prb;
        seg_unit0_reg  <= {UNIT_W{1'b0}};
        seg_units_reg  <= units_of(first_seg_prb, step24);
        phase_reg      <= {`FI_SLOPE_W{1'b0}};
        for (g_4 = 0; g_4 < NGROUP; g_4 = g_4 + 1) begin
          if (origin[5*g_4+:5] == 5'd0) begin
            m_reg[12*g_4+:12] <= 12'd0;
            t_reg[5*g_4+:5]   <= 5'd0;
          end else begin
            m_reg[12*g_4+:12] <= 12'hfff;
            t_reg[5*g_4+:5]   <= span2 - origin[5*g_4+:5];
          end
        end
      end

      if (unit_fire) begin
        for (g_4 = 0; g_4 < NGROUP; g_4 = g_4 + 1) begin
          if (unit_group == g_4[1:0]) begin
            recv_reg[UNIT_W*g_4+:UNIT_W] <= recv_reg[UNIT_W*g_4+:UNIT_W] + 1'b1;
          end
        end
      end

      if (issue) begin
        plan_valid_reg <= 1'b0;
        if (plan_last_reg) begin
          job_reg <= 1'b0;
        end
      end

      if (load) begin
        plan_valid_reg <= 1'b1;
        plan_last_reg  <= out_last;
        plan_first_reg <= plan_first;
        seq_index_reg  <= seq_index_reg + 1'b1;
        m_reg          <= m_next;
        t_reg          <= t_next;
        phase_reg      <= phase_reg + slope_reg;
        if (out_last) begin
          seq_active_reg <= 1'b0;
        end else if (seg_left_reg == 1) begin
          seg_unit0_reg <= seg_unit0_reg + seg_units_reg;
          if (prb_left_reg < bundle_prb) begin
            seg_left_reg  <= {prb_left_reg, 3'b000} + {1'b0, prb_left_reg, 2'b00};
            seg_units_reg <= units_of(prb_left_reg, step24);
            prb_left_reg  <= 9'd0;
          end else begin
            seg_left_reg  <= {bundle_prb, 3'b000} + {1'b0, bundle_prb, 2'b00};
            seg_units_reg <= units_of(bundle_prb, step24);
            prb_left_reg  <= prb_left_reg - bundle_prb;
          end
        end else begin
          seg_left_reg <= seg_left_reg - 1'b1;
        end
      end
    end
  end

  // plan data
  always @(posedge aclk) begin
    if (load) begin
      plan_eff_reg    <= plan_eff;
      plan_pos_reg    <= plan_pos;
      plan_needed_reg <= plan_needed;
      plan_sc_reg     <= {prb_start, 3'b000} + {1'b0, prb_start, 2'b00} + seq_index_reg;
      plan_phase_reg  <= phase_reg[`FI_SLOPE_W-1-:10];
    end
  end

  // a: issued plan
  reg                a_last_reg;
  reg [`FI_SC_W-1:0] a_sc_reg;
  reg [NGROUP*3-1:0] a_eff_reg;
  reg [NGROUP*7-1:0] a_pos_reg;

  always @(posedge aclk) begin
    a_last_reg  <= plan_last_reg;
    a_sc_reg    <= plan_sc_reg;
    a_eff_reg   <= plan_eff_reg;
    a_pos_reg   <= plan_pos_reg;
    a_first_reg <= plan_first_reg;
  end

  wire [15:0] phasor_cos;
  wire [15:0] phasor_sin;

  fi_chest_phasor u_phasor (
      .aclk   (aclk),
      .index  (plan_phase_reg),
      .cos_out(phasor_cos),
      .sin_out(phasor_sin)
  );

  // b: taps and unit data
  reg     [    NGROUP*NTAP*16-1:0] b_coef_reg;
  reg     [NLAYER*NTAP*LINK_W-1:0] b_data_reg;
  reg                              b_last_reg;
  reg     [          `FI_SC_W-1:0] b_sc_reg;
  reg     [                  15:0] b_cos_reg;
  reg     [                  15:0] b_sin_reg;
  reg     [    NGROUP*NTAP*16-1:0] coef_next;
  reg     [NLAYER*NTAP*LINK_W-1:0] data_next;
  reg     [                   2:0] slot;
  reg     [                   1:0] data_group;
  reg     [                   1:0] coef_group;
  integer                          t;

  always @(*) begin
    for (g_5 = 0; g_5 < NGROUP; g_5 = g_5 + 1) begin
      case (a_eff_reg[3*g_5+:3])
        EFF_HOLD:  coef_next[64*g_5+:64] = {48'd0, 16'h4000};
        EFF_SET_A: coef_next[64*g_5+:64] = set_taps_reg[16*(4*(a_pos_reg[7*g_5+:7]-7'd24))+:64];
        EFF_SET_B: coef_next[64*g_5+:64] = set_taps_reg[16*(96+4*(a_pos_reg[7*g_5+:7]-7'd24))+:64];
        default:   coef_next[64*g_5+:64] = finterp_taps(a_eff_reg[3*g_5+:3], a_pos_reg[7*g_5+:7]);
      endcase
    end
    for (l_2 = 0; l_2 < NLAYER; l_2 = l_2 + 1) begin
      data_group = layer_group[2*l_2+:2];
      for (t = 0; t < NTAP; t = t + 1) begin
        slot = a_first_reg[UNIT_W*data_group+:3] + t[2:0];
        data_next[LINK_W*(NTAP*l_2+t)+:LINK_W] = window_reg[{l_2[1:0], slot}];
      end
    end
  end

  always @(posedge aclk) begin
    b_coef_reg <= coef_next;
    b_data_reg <= data_next;
    b_last_reg <= a_last_reg;
    b_sc_reg   <= a_sc_reg;
    b_cos_reg  <= phasor_cos;
    b_sin_reg  <= phasor_sin;
  end

  // c: tap products
  reg     [NLAYER*NTAP*2*NANT*32-1:0] c_prod_reg;
  reg                                 c_last_reg;
  reg     [             `FI_SC_W-1:0] c_sc_reg;
  reg     [                     15:0] c_cos_reg;
  reg     [                     15:0] c_sin_reg;
  reg     [NLAYER*NTAP*2*NANT*32-1:0] prod_next;
  integer                             v;

  always @(*) begin
    for (l_3 = 0; l_3 < NLAYER; l_3 = l_3 + 1) begin
      coef_group = layer_group[2*l_3+:2];
      for (t_1 = 0; t_1 < NTAP; t_1 = t_1 + 1) begin
        for (v = 0; v < 2 * NANT; v = v + 1) begin
          prod_next[32*(2*NANT*(NTAP*l_3+t_1)+v)+:32] =
              $signed(b_coef_reg[16*(NTAP*coef_group+t_1)+:16]) *
              $signed(b_data_reg[LINK_W*(NTAP*l_3+t_1)+16*v+:16]);
        end
      end
    end
  end

  always @(posedge aclk) begin
    c_prod_reg <= prod_next;
    c_last_reg <= b_last_reg;
    c_sc_reg   <= b_sc_reg;
    c_cos_reg  <= b_cos_reg;
    c_sin_reg  <= b_sin_reg;
  end

  // d: pairs of taps
  reg [NLAYER*2*2*NANT*33-1:0] d_sum_reg;
  reg                          d_last_reg;
  reg [          `FI_SC_W-1:0] d_sc_reg;
  reg [                  15:0] d_cos_reg;
  reg [                  15:0] d_sin_reg;
  reg [NLAYER*2*2*NANT*33-1:0] pair_next;

  always @(*) begin
    for (l_4 = 0; l_4 < NLAYER; l_4 = l_4 + 1) begin
      for (t_2 = 0; t_2 < 2; t_2 = t_2 + 1) begin
        for (v_1 = 0; v_1 < 2 * NANT; v_1 = v_1 + 1) begin
          pair_next[33*(2*NANT*(2*l_4+t_2)+v_1)+:33] =
              {c_prod_reg[32*(2*NANT*(NTAP*l_4+2*t_2)+v_1)+31], c_prod_reg[32*(2*NANT*(NTAP*l_4+2*t_2)+v_1)+:32]} +
              {c_prod_reg[32*(2*NANT*(NTAP*l_4+2*t_2+1)+v_1)+31],
               c_prod_reg[32*(2*NANT*(NTAP*l_4+2*t_2+1)+v_1)+:32]};
        end
      end
    end
  end

  always @(posedge aclk) begin
    d_sum_reg  <= pair_next;
    d_last_reg <= c_last_reg;
    d_sc_reg   <= c_sc_reg;
    d_cos_reg  <= c_cos_reg;
    d_sin_reg  <= c_sin_reg;
  end

  // e: filtered estimates
  reg [   ROW_W-1:0] e_y_reg;
  reg                e_last_reg;
  reg [`FI_SC_W-1:0] e_sc_reg;
  reg [        15:0] e_cos_reg;
  reg [        15:0] e_sin_reg;
  reg [   ROW_W-1:0] y_next;
  reg [        33:0] total;

  function automatic [15:0] round_sat;
    input [35:0] value;
    input integer shift;
    reg [35:0] rounded;
    begin
      rounded = $signed(value + (36'd1 << (shift - 1))) >>> shift;
      if (rounded[35:15] == {21{rounded[15]}}) begin
        round_sat = rounded[15:0];
      end else begin
        round_sat = rounded[35] ? 16'h8000 : 16'h7fff;
      end
    end
  endfunction

  always @(*) begin
    for (l_5 = 0; l_5 < NLAYER; l_5 = l_5 + 1) begin
      for (v_2 = 0; v_2 < 2 * NANT; v_2 = v_2 + 1) begin
        total = {d_sum_reg[33*(2*NANT*(2*l_5)+v_2)+32], d_sum_reg[33*(2*NANT*(2*l_5)+v_2)+:33]} +
            {d_sum_reg[33*(2*NANT*(2*l_5+1)+v_2)+32], d_sum_reg[33*(2*NANT*(2*l_5+1)+v_2)+:33]};
        y_next[16*(2*NANT*l_5+v_2)+:16] = round_sat({{2{total[33]}}, total}, 14);
      end
    end
  end

  always @(posedge aclk) begin
    e_y_reg    <= y_next;
    e_last_reg <= d_last_reg;
    e_sc_reg   <= d_sc_reg;
    e_cos_reg  <= d_cos_reg;
    e_sin_reg  <= d_sin_reg;
  end

  // f: re-rotation products
  reg     [`FI_NLINK*4*32-1:0] f_prod_reg;
  reg                          f_last_reg;
  reg     [      `FI_SC_W-1:0] f_sc_reg;
  reg     [`FI_NLINK*4*32-1:0] rot_next;
  integer                      k;

  always @(*) begin
    for (k = 0; k < `FI_NLINK; k = k + 1) begin
      rot_next[128*k+:32] = $signed(e_y_reg[32*k+:16]) * $signed(e_cos_reg);
      rot_next[128*k+32+:32] = $signed(e_y_reg[32*k+16+:16]) * $signed(e_sin_reg);
      rot_next[128*k+64+:32] = $signed(e_y_reg[32*k+16+:16]) * $signed(e_cos_reg);
      rot_next[128*k+96+:32] = $signed(e_y_reg[32*k+:16]) * $signed(e_sin_reg);
    end
  end

  always @(posedge aclk) begin
    f_prod_reg <= rot_next;
    f_last_reg <= e_last_reg;
    f_sc_reg   <= e_sc_reg;
  end

  // g: rows
  reg [ROW_W-1:0] row_next;
  reg [     32:0] rot_sum;

  always @(*) begin
    for (k_1 = 0; k_1 < `FI_NLINK; k_1 = k_1 + 1) begin
      rot_sum = {f_prod_reg[128*k_1+31], f_prod_reg[128*k_1+:32]} +
          {f_prod_reg[128*k_1+63], f_prod_reg[128*k_1+32+:32]};
      row_next[32*k_1+:16] = round_sat({{3{rot_sum[32]}}, rot_sum}, 14);
      rot_sum = {f_prod_reg[128*k_1+95], f_prod_reg[128*k_1+64+:32]} -
          {f_prod_reg[128*k_1+127], f_prod_reg[128*k_1+96+:32]};
      row_next[32*k_1+16+:16] = round_sat({{3{rot_sum[32]}}, rot_sum}, 14);
      if (!layer_on[k_1/NANT]) begin
        row_next[32*k_1+:32] = 32'd0;
      end
    end
  end

  // valid along a .. f
  always @(posedge aclk) begin
    if (!run) begin
      valid_reg  <= {DEPTH{1'b0}};
      flight_reg <= {(OUT_LOG2 + 1) {1'b0}};
    end else begin
      valid_reg  <= {valid_reg[DEPTH-2:0], issue};
      flight_reg <= flight_reg + {{OUT_LOG2{1'b0}}, issue} - {{OUT_LOG2{1'b0}}, out_push};
    end
  end

  assign out_push = valid_reg[DEPTH-2];

  wire [OUT_W-1:0] out_data;
  wire             out_valid;

  assign row_valid = run && out_valid;

  /* verilator lint_off PINCONNECTEMPTY */  // pushes are limited by the issue credits
  fi_fifo #(
      .WIDTH     (OUT_W),
      .DEPTH_LOG2(OUT_LOG2)
  ) u_out (
      .aclk   (aclk),
      .aresetn(run),
      .s_valid(out_push),
      .s_ready(),
      .s_data ({f_last_reg, f_sc_reg, row_next}),
      .m_valid(out_valid),
      .m_ready(row_ready),
      .m_data (out_data),
      .count  (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign row_h      = out_data[ROW_W-1:0];
  assign row_sc     = out_data[ROW_W+:`FI_SC_W];
  assign row_last   = out_data[OUT_W-1];
  assign row_entry  = entry_reg;
  assign row_exp    = {NLAYER{exp_reg}};
  assign row_rscale = rscale;

endmodule
