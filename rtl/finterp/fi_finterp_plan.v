`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_finterp_plan #(
    parameter UNIT_W = 11
) (
    input  wire                   aclk,
    input  wire                   run,
    input  wire                   hdr_fire,
    input  wire                   unit_fire,
    input  wire [            1:0] unit_group,
    input  wire                   room,
    input  wire [            2:0] kernel,
    input  wire [            4:0] span2,
    input  wire [            3:0] step24,
    input  wire [           14:0] origin,
    input  wire [            2:0] group_used,
    input  wire [   `FI_SC_W-1:0] nsc,
    input  wire [            8:0] prb_start,
    input  wire [            8:0] prb_count,
    input  wire [            8:0] bundle_prb,
    input  wire [            8:0] first_seg_prb,
    input  wire [`FI_SLOPE_W-1:0] slope,
    output wire                   issue,
    output wire                   last_issue,
    output wire                   busy,
    output wire                   unit_space,
    output wire [            2:0] unit_slot,
    output wire                   a_valid,
    output wire                   a_last,
    output wire [   `FI_SC_W-1:0] a_sc,
    output wire [            8:0] a_eff,
    output wire [           20:0] a_pos,
    output wire [   3*UNIT_W-1:0] a_first,
    output wire [           15:0] a_cos,
    output wire [           15:0] a_sin
);

  localparam NGROUP = 3;
  localparam SLOTS = 8;

  localparam [2:0] EFF_HOLD = 3'd0;
  localparam [2:0] EFF_LINEAR = 3'd1;
  localparam [2:0] EFF_SECOND = 3'd2;
  localparam [2:0] EFF_CUBIC = 3'd3;
  localparam [2:0] EFF_PARABOLIC = 3'd4;
  localparam [2:0] EFF_SET_A = 3'd5;
  localparam [2:0] EFF_SET_B = 3'd6;

  integer g_1;
  integer g_2;
  integer g_3;
  integer g_4;
  integer g_5;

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

  // stage a: issued plan
  reg                     a_valid_reg;
  reg                     a_last_reg;
  reg [     `FI_SC_W-1:0] a_sc_reg;
  reg [     NGROUP*3-1:0] a_eff_reg;
  reg [     NGROUP*7-1:0] a_pos_reg;
  reg [NGROUP*UNIT_W-1:0] a_first_reg;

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
      end else if ((kernel == 3'd0) || (count == 12'd2)) begin
        eff         = EFF_LINEAR;
        first_local = mloc;
        x24         = mu24;
      end else if ((kernel == 3'd1) || (count == 12'd3) || (mloc == 12'd0) ||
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
        eff         = (kernel == 3'd2) ? EFF_CUBIC : (kernel == 3'd3) ? EFF_PARABOLIC :
            (kernel == 3'd4) ? EFF_SET_A : EFF_SET_B;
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
    for (g_5 = 0; g_5 < NGROUP; g_5 = g_5 + 1) begin
      plan_ready[g_5] = !group_used[g_5] ||
          (recv_reg[UNIT_W*g_5+:UNIT_W] >= plan_needed_reg[UNIT_W*g_5+:UNIT_W]);
    end
  end

  wire load;
  wire out_last;

  assign issue      = plan_valid_reg && (&plan_ready) && room;
  assign last_issue = issue && plan_last_reg;
  assign load       = seq_active_reg && (!plan_valid_reg || issue);

  // a slot is free once neither the registered plan nor the plan in stage a reads it
  reg [UNIT_W-1:0] window_base;
  reg              space;

  always @(*) begin
    space       = 1'b0;
    window_base = {UNIT_W{1'b0}};
    for (g_2 = 0; g_2 < NGROUP; g_2 = g_2 + 1) begin
      if (unit_group == g_2[1:0]) begin
        window_base = a_valid_reg ? a_first_reg[UNIT_W*g_2+:UNIT_W] :
            plan_first_reg[UNIT_W*g_2+:UNIT_W];
        space = (recv_reg[UNIT_W*g_2+:UNIT_W] - window_base) < SLOTS;
      end
    end
  end

  assign unit_space = space;
  assign unit_slot  = recv_reg[UNIT_W*unit_group+:3];

  // sequencer state
  reg [NGROUP*12-1:0] m_next;
  reg [ NGROUP*5-1:0] t_next;
  reg [          4:0] t_step;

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

  reg hdr_load_reg;

  always @(posedge aclk) begin
    if (!run) begin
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
      a_valid_reg    <= 1'b0;
    end else begin
      a_valid_reg  <= issue;
      hdr_load_reg <= hdr_fire;

      if (hdr_fire) begin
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
      end

      if (load) begin
        plan_valid_reg <= 1'b1;
        plan_last_reg  <= out_last;
        plan_first_reg <= plan_first;
        seq_index_reg  <= seq_index_reg + 1'b1;
        m_reg          <= m_next;
        t_reg          <= t_next;
        phase_reg      <= phase_reg + slope;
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

  always @(posedge aclk) begin
    a_last_reg  <= plan_last_reg;
    a_sc_reg    <= plan_sc_reg;
    a_eff_reg   <= plan_eff_reg;
    a_pos_reg   <= plan_pos_reg;
    a_first_reg <= plan_first_reg;
  end

  // phasor of the issued subcarrier, ready with stage a
  wire [15:0] phasor_cos;
  wire [15:0] phasor_sin;

  fi_chest_phasor u_phasor (
      .aclk   (aclk),
      .index  (plan_phase_reg),
      .cos_out(phasor_cos),
      .sin_out(phasor_sin)
  );

  assign busy    = seq_active_reg || plan_valid_reg || a_valid_reg;
  assign a_valid = a_valid_reg;
  assign a_last  = a_last_reg;
  assign a_sc    = a_sc_reg;
  assign a_eff   = a_eff_reg;
  assign a_pos   = a_pos_reg;
  assign a_first = a_first_reg;
  assign a_cos   = phasor_cos;
  assign a_sin   = phasor_sin;

endmodule
