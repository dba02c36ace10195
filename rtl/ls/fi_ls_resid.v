`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_ls_resid (
    input  wire                            aclk,
    input  wire                            run,
    input  wire                            rec_valid,
    output wire                            rec_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the symbol bit is folded into the sign bits
    input  wire [           `FI_REC_W-1:0] rec_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            `FI_SC_W-1:0] pushed,
    input  wire                            row_valid,
    output wire                            row_ready,
    input  wire [            `FI_SC_W-1:0] row_sc,
    input  wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h,
    input  wire                            row_last,
    input  wire [        `FI_RSCALE_W-1:0] row_rscale,
    output wire                            cov_valid,
    output wire [         `FI_ENTRY_W-1:0] cov_entry,
    output wire [                     7:0] cov_bundle,
    output wire [       `FI_COV_REC_W-1:0] cov_rec,
    output wire                            item_done,
    output wire [                    21:0] item_noise
);

  `include "fi_ls_tbl.vh"

  localparam NANT = `FI_NANT;
  localparam NLAYER = `FI_NLAYER;
  localparam NGROUP = 3;
  localparam VEC_W = 2 * NANT * 16;
  localparam TERM_W = 2 * NANT * 17;
  localparam NFIELD = 16;
  localparam SUM_W = 48;
  localparam COUNT_W = 16;

  localparam [15:0] LOO_INT_1 = 16'd13377;
  localparam [15:0] LOO_INT_2 = 16'd18919;
  localparam [15:0] LOO_INT_4 = 16'd26755;
  localparam [15:0] LOO_EDGE_1 = 16'd11585;
  localparam [15:0] LOO_EDGE_2 = 16'd16384;
  localparam [15:0] LOO_EDGE_4 = 16'd23170;

  // the item, from its head record
  reg                    active_reg;
  reg                    total_seen_reg;
  reg                    rows_seen_reg;
  reg  [           23:0] ports_reg;
  reg  [            1:0] length_log2_reg;
  reg  [            7:0] pscale_reg;
  reg  [  `FI_EXP_W-1:0] common_exp_reg;
  reg  [   `FI_SC_W-1:0] first_sc_reg;
  reg  [`FI_ENTRY_W-1:0] entry_reg;
  reg  [           21:0] noise_reg;

  wire [            2:0] rank;
  wire [            1:0] length_log2;
  wire [           15:0] loo_interior;
  wire [           15:0] loo_edge;

  assign rank = ports_reg[`FI_D_RANK_LSB+:`FI_D_RANK_W];
  assign length_log2 = length_log2_reg;
  assign loo_interior = (length_log2 == 2'd0) ? LOO_INT_1 :
      (length_log2 == 2'd1) ? LOO_INT_2 : LOO_INT_4;
  assign loo_edge = (length_log2 == 2'd0) ? LOO_EDGE_1 :
      (length_log2 == 2'd1) ? LOO_EDGE_2 : LOO_EDGE_4;

  // head record
  wire [         1:0] head_kind;
  wire                head_seg_end;
  wire                head_sym_end;
  wire [         1:0] head_group;
  wire                head_re_last;
  wire [         3:0] head_neg;
  wire [`FI_SC_W-1:0] head_index;
  wire [ 4*VEC_W-1:0] head_data;
  wire [`FI_SC_W-1:0] row_index;

  assign head_kind = rec_data[`FI_RK_KIND_LSB+:2];
  assign head_seg_end = rec_data[`FI_RK_SEGEND];
  assign head_sym_end = rec_data[`FI_RK_SYMEND];
  assign head_group = rec_data[`FI_RK_GROUP_LSB+:2];
  assign head_re_last = rec_data[`FI_RK_RELAST];
  assign head_neg = rec_data[`FI_RK_NEG_LSB+:4];
  assign head_index = rec_data[`FI_RK_INDEX_LSB+:`FI_SC_W];
  assign head_data = rec_data[`FI_RK_DATA_LSB+:4*VEC_W];
  assign row_index = row_sc - first_sc_reg;

  // layers of each group
  reg     [NLAYER-1:0] group_layers[0:NGROUP-1];
  integer              l;
  integer              l_1;
  integer              l_2;
  integer              l_3;
  integer              l_4;
  integer              a;
  integer              a_2;
  integer              a_3;
  integer              a_4;
  integer              g;

  always @(*) begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      for (l = 0; l < NLAYER; l = l + 1) begin
        group_layers[g][l] = ({1'b0, rank} > l[3:0]) &&
            (ports_reg[`FI_D_LMAP_LSB+4*l+:2] == g[1:0]);
      end
    end
  end

  // leave-one-out history
  reg  [ 4*VEC_W-1:0] hist1_reg;
  reg  [ 4*VEC_W-1:0] hist2_reg;
  reg  [         5:0] seen_reg;

  // unit record being taken apart
  reg                 unit_busy_reg;
  reg  [ 4*VEC_W-1:0] unit_data_reg;
  reg  [         1:0] unit_group_reg;
  reg                 unit_end_reg;
  reg                 unit_last_reg;
  reg  [2*NLAYER-1:0] unit_pending_reg;
  reg  [         1:0] unit_seen_reg;

  wire [         1:0] head_seen;
  wire                head_first;
  wire                head_seg_last;
  reg  [2*NLAYER-1:0] head_mask;

  assign head_first = rec_data[`FI_RK_SEGFIRST];
  assign head_seg_last = rec_data[`FI_RK_SEGLAST];
  assign head_seen = head_first ? 2'd0 : seen_reg[2*head_group+:2];

  always @(*) begin
    for (l_1 = 0; l_1 < NLAYER; l_1 = l_1 + 1) begin
      head_mask[2*l_1]   = group_layers[head_group][l_1] && (head_seen != 2'd0);
      head_mask[2*l_1+1] = group_layers[head_group][l_1] && (head_seen != 2'd0) && head_seg_last;
    end
  end

  // next unit sample, lowest pending first
  reg [         2:0] pick;
  reg                pick_found;
  reg [2*NLAYER-1:0] pending_after;

  always @(*) begin
    pick       = 3'd0;
    pick_found = 1'b0;
    for (l_2 = 2 * NLAYER - 1; l_2 >= 0; l_2 = l_2 - 1) begin
      if (unit_pending_reg[l_2]) begin
        pick       = l_2[2:0];
        pick_found = 1'b1;
      end
    end
    pending_after = unit_pending_reg & ~({{(2 * NLAYER - 1) {1'b0}}, pick_found} << pick);
  end

  // issue decisions
  reg                issue_valid;
  reg                issue_sample;
  reg                issue_end;
  reg                issue_last;
  reg                issue_avg;
  reg [  TERM_W-1:0] issue_t1;
  reg [4*TERM_W-1:0] issue_terms;
  reg [        15:0] issue_scale;
  reg                pop;
  reg                take_row;
  reg                latch_unit;
  reg                unit_finish;
  reg                load_item;
  reg                row_free;

  function automatic [TERM_W-1:0] widen;
    input [VEC_W-1:0] value;
    input negate_value;
    integer c;
    begin
      for (c = 0; c < 2 * NANT; c = c + 1) begin
        if (negate_value) begin
          widen[17*c+:17] = -{value[16*c+15], value[16*c+:16]};
        end else begin
          widen[17*c+:17] = {value[16*c+15], value[16*c+:16]};
        end
      end
    end
  endfunction

  always @(*) begin
    issue_valid  = 1'b0;
    issue_sample = 1'b0;
    issue_end    = 1'b0;
    issue_last   = 1'b0;
    issue_avg    = 1'b0;
    issue_t1     = {TERM_W{1'b0}};
    issue_terms  = {4 * TERM_W{1'b0}};
    issue_scale  = 16'd0;
    pop          = 1'b0;
    take_row     = 1'b0;
    latch_unit   = 1'b0;
    unit_finish  = 1'b0;
    load_item    = 1'b0;

    // A row that no record still to come can use is dropped at once. Records arrive in subcarrier
    // order, so that is every row below the head record, or below the pushed count while the
    // record fifo is empty.
    if (rec_valid) begin
      row_free = (head_kind == `FI_RK_HEAD) || (row_index < head_index);
    end else begin
      row_free = (row_index < pushed);
    end
    row_free = row_free && active_reg && !rows_seen_reg && row_valid;
    take_row = row_free;

    if (unit_busy_reg) begin
      // one leave-one-out sample a cycle
      issue_valid  = 1'b1;
      issue_sample = 1'b1;
      if (!pick[0]) begin
        issue_t1 = widen(hist1_reg[VEC_W*pick[2:1]+:VEC_W], 1'b0);
        if (unit_seen_reg == 2'd1) begin
          issue_terms[0+:TERM_W] = widen(unit_data_reg[VEC_W*pick[2:1]+:VEC_W], 1'b0);
          issue_scale = loo_edge;
        end else begin
          issue_terms[0+:TERM_W] = widen(hist2_reg[VEC_W*pick[2:1]+:VEC_W], 1'b0);
          issue_terms[TERM_W+:TERM_W] = widen(unit_data_reg[VEC_W*pick[2:1]+:VEC_W], 1'b0);
          issue_avg = 1'b1;
          issue_scale = loo_interior;
        end
      end else begin
        issue_t1 = widen(unit_data_reg[VEC_W*pick[2:1]+:VEC_W], 1'b0);
        issue_terms[0+:TERM_W] = widen(hist1_reg[VEC_W*pick[2:1]+:VEC_W], 1'b0);
        issue_scale = loo_edge;
      end
      if (pending_after == {2 * NLAYER{1'b0}}) begin
        unit_finish = 1'b1;
        issue_end   = unit_end_reg;
        issue_last  = unit_last_reg;

        // a unit of the other group shares no history with this one, so it is taken at once
        if (rec_valid && (head_kind == `FI_RK_UNIT) && (head_group != unit_group_reg) &&
            ((head_mask != {2 * NLAYER{1'b0}}) || !head_seg_end)) begin
          pop        = 1'b1;
          latch_unit = 1'b1;
        end
      end
    end else if (rec_valid) begin
      case (head_kind)
        `FI_RK_UNIT: begin
          pop        = 1'b1;
          latch_unit = 1'b1;
          if (head_mask == {2 * NLAYER{1'b0}}) begin
            issue_valid = head_seg_end;
            issue_end   = head_seg_end;
            issue_last  = head_sym_end;
          end
        end
        `FI_RK_RE: begin
          if (row_valid && (row_index >= head_index)) begin
            pop          = 1'b1;
            take_row     = head_re_last;
            issue_valid  = 1'b1;
            issue_sample = 1'b1;
            issue_end    = head_seg_end;
            issue_last   = head_sym_end;
            issue_t1     = widen(head_data[VEC_W-1:0], 1'b0);
            for (l_3 = 0; l_3 < NLAYER; l_3 = l_3 + 1) begin
              if (group_layers[head_group][l_3]) begin
                issue_terms[TERM_W*l_3+:TERM_W] = widen(row_h[VEC_W*l_3+:VEC_W], head_neg[l_3]);
              end
            end
            issue_scale = row_rscale[16*head_group+:16];
          end
        end
        // the next item starts once this one has its total and all its rows
        `FI_RK_HEAD: begin
          if (!active_reg) begin
            pop       = 1'b1;
            load_item = 1'b1;
          end
        end
        default: begin
          pop         = 1'b1;
          issue_valid = head_seg_end;
          issue_end   = head_seg_end;
          issue_last  = head_sym_end;
        end
      endcase
    end
  end

  assign rec_ready = pop;
  assign row_ready = take_row;

  // unit state and history
  always @(posedge aclk) begin
    if (latch_unit) begin
      unit_data_reg  <= head_data;
      unit_group_reg <= head_group;
      unit_end_reg   <= head_seg_end;
      unit_last_reg  <= head_sym_end;
      unit_seen_reg  <= head_seen;
    end
  end

  always @(posedge aclk) begin
    if (!run || load_item) begin
      unit_busy_reg    <= 1'b0;
      unit_pending_reg <= {2 * NLAYER{1'b0}};
      seen_reg         <= 6'd0;
    end else begin
      if (unit_busy_reg) begin
        unit_pending_reg <= pending_after;
        if (unit_finish) begin
          unit_busy_reg <= 1'b0;
          seen_reg[2*unit_group_reg+:2] <= (unit_seen_reg == 2'd2) ? 2'd2 : unit_seen_reg + 2'd1;
        end
      end
      if (latch_unit) begin
        unit_pending_reg <= head_mask;
        unit_busy_reg    <= (head_mask != {2 * NLAYER{1'b0}});
        if (head_mask == {2 * NLAYER{1'b0}}) begin
          seen_reg[2*head_group+:2] <= (head_seen == 2'd2) ? 2'd2 : head_seen + 2'd1;
        end
      end
    end
  end

  // a unit's estimates become history once its samples are out
  always @(posedge aclk) begin
    for (l_4 = 0; l_4 < NLAYER; l_4 = l_4 + 1) begin
      if (latch_unit && (head_mask == {2 * NLAYER{1'b0}}) && group_layers[head_group][l_4]) begin
        hist2_reg[VEC_W*l_4+:VEC_W] <= hist1_reg[VEC_W*l_4+:VEC_W];
        hist1_reg[VEC_W*l_4+:VEC_W] <= head_data[VEC_W*l_4+:VEC_W];
      end else if (unit_busy_reg && unit_finish && group_layers[unit_group_reg][l_4]) begin
        hist2_reg[VEC_W*l_4+:VEC_W] <= hist1_reg[VEC_W*l_4+:VEC_W];
        hist1_reg[VEC_W*l_4+:VEC_W] <= unit_data_reg[VEC_W*l_4+:VEC_W];
      end
    end
  end

  // sample pipeline: i, x, y, p0 .. p4
  reg                i_avg_reg;
  reg [  TERM_W-1:0] i_t1_reg;
  reg [4*TERM_W-1:0] i_terms_reg;
  reg [        15:0] i_scale_reg;

  always @(posedge aclk) begin
    i_t1_reg    <= issue_t1;
    i_terms_reg <= issue_terms;
    i_scale_reg <= issue_scale;
    i_avg_reg   <= issue_avg;
  end

  // x: prediction
  reg [2*NANT*19-1:0] x_t2_reg;
  reg [   TERM_W-1:0] x_t1_reg;
  reg [         15:0] x_scale_reg;
  reg [         18:0] t2_value;

  reg [2*NANT*19-1:0] t2_next;

  always @(*) begin
    for (a = 0; a < 2 * NANT; a = a + 1) begin
      if (i_avg_reg) begin
        t2_value = ({{2{i_terms_reg[17*a+16]}}, i_terms_reg[17*a+:17]} +
            {{2{i_terms_reg[TERM_W+17*a+16]}}, i_terms_reg[TERM_W+17*a+:17]} + 19'd1);
        t2_value = {t2_value[18], t2_value[18:1]};
      end else begin
        t2_value = {{2{i_terms_reg[17*a+16]}}, i_terms_reg[17*a+:17]} +
            {{2{i_terms_reg[TERM_W+17*a+16]}}, i_terms_reg[TERM_W+17*a+:17]} +
            {{2{i_terms_reg[2*TERM_W+17*a+16]}}, i_terms_reg[2*TERM_W+17*a+:17]} +
            {{2{i_terms_reg[3*TERM_W+17*a+16]}}, i_terms_reg[3*TERM_W+17*a+:17]};
      end
      t2_next[19*a+:19] = t2_value;
    end
  end

  always @(posedge aclk) begin
    x_t2_reg    <= t2_next;
    x_t1_reg    <= i_t1_reg;
    x_scale_reg <= i_scale_reg;
  end

  // y: residual
  reg [VEC_W-1:0] y_x_reg;
  reg [     15:0] y_scale_reg;
  reg [     19:0] diff;

  function automatic [15:0] sat16;
    input [19:0] value;
    begin
      if ($signed(value) > 20'sd32767) begin
        sat16 = 16'h7fff;
      end else if ($signed(value) < -20'sd32768) begin
        sat16 = 16'h8000;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

  reg [VEC_W-1:0] x_next;

  always @(*) begin
    for (a_2 = 0; a_2 < 2 * NANT; a_2 = a_2 + 1) begin
      diff = {{3{x_t1_reg[17*a_2+16]}}, x_t1_reg[17*a_2+:17]} - {x_t2_reg[19*a_2+18], x_t2_reg[19*a_2+:19]};
      x_next[16*a_2+:16] = sat16(diff);
    end
  end

  always @(posedge aclk) begin
    y_x_reg     <= x_next;
    y_scale_reg <= x_scale_reg;
  end

  // p0: scale
  reg [2*NANT*33-1:0] p0_prod_reg;

  reg [2*NANT*33-1:0] scale_next;

  always @(*) begin
    for (a_3 = 0; a_3 < 2 * NANT; a_3 = a_3 + 1) begin
      scale_next[33*a_3+:33] = $signed(y_x_reg[16*a_3+:16]) * $signed({1'b0, y_scale_reg});
    end
  end

  always @(posedge aclk) begin
    p0_prod_reg <= scale_next;
  end

  // p1: round
  reg [VEC_W-1:0] p1_x_reg;
  reg [     33:0] scaled;

  reg [VEC_W-1:0] xs_next;

  always @(*) begin
    for (a_4 = 0; a_4 < 2 * NANT; a_4 = a_4 + 1) begin
      scaled = ({p0_prod_reg[33*a_4+32], p0_prod_reg[33*a_4+:33]} + 34'd8192);
      scaled = {{14{scaled[33]}}, scaled[33:14]};
      if (scaled[33:15] == {19{scaled[15]}}) begin
        xs_next[16*a_4+:16] = scaled[15:0];
      end else begin
        xs_next[16*a_4+:16] = scaled[33] ? 16'h8000 : 16'h7fff;
      end
    end
  end

  always @(posedge aclk) begin
    p1_x_reg <= xs_next;
  end

  // p2: outer products
  reg     [NANT*2*32-1:0] p2_diag_reg;
  reg     [   6*4*32-1:0] p2_off_reg;
  integer                 i;
  integer                 j;
  integer                 pair;

  reg     [NANT*2*32-1:0] diag_next;
  reg     [   6*4*32-1:0] off_next;

  always @(*) begin
    pair = 0;
    for (i = 0; i < NANT; i = i + 1) begin
      diag_next[64*i+:32] = $signed(p1_x_reg[32*i+:16]) * $signed(p1_x_reg[32*i+:16]);
      diag_next[64*i+32+:32] = $signed(p1_x_reg[32*i+16+:16]) * $signed(p1_x_reg[32*i+16+:16]);
      for (j = i + 1; j < NANT; j = j + 1) begin
        off_next[128*pair+:32] = $signed(p1_x_reg[32*i+:16]) * $signed(p1_x_reg[32*j+:16]);
        off_next[128*pair+32+:32] = $signed(p1_x_reg[32*i+16+:16]) * $signed(p1_x_reg[32*j+16+:16]);
        off_next[128*pair+64+:32] = $signed(p1_x_reg[32*i+16+:16]) * $signed(p1_x_reg[32*j+:16]);
        off_next[128*pair+96+:32] = $signed(p1_x_reg[32*i+:16]) * $signed(p1_x_reg[32*j+16+:16]);
        pair = pair + 1;
      end
    end
  end

  always @(posedge aclk) begin
    p2_diag_reg <= diag_next;
    p2_off_reg  <= off_next;
  end

  // p3: fields of one sample
  reg     [NFIELD*33-1:0] p3_field_reg;

  reg     [NFIELD*33-1:0] field_next;
  integer                 k;

  always @(*) begin
    for (k = 0; k < NANT; k = k + 1) begin
      field_next[33*k+:33] = {1'b0, p2_diag_reg[64*k+:32]} + {1'b0, p2_diag_reg[64*k+32+:32]};
    end
    for (k = 0; k < 6; k = k + 1) begin
      field_next[33*(NANT+2*k)+:33] = {p2_off_reg[128*k+31], p2_off_reg[128*k+:32]} +
          {p2_off_reg[128*k+63], p2_off_reg[128*k+32+:32]};
      field_next[33*(NANT+2*k+1)+:33] = {p2_off_reg[128*k+95], p2_off_reg[128*k+64+:32]} -
          {p2_off_reg[128*k+127], p2_off_reg[128*k+96+:32]};
    end
  end

  always @(posedge aclk) begin
    p3_field_reg <= field_next;
  end

  // control along the sample pipeline: i, x, y, p0, p1, p2, p3
  reg [6:0] s_valid_reg;
  reg [6:0] s_sample_reg;
  reg [6:0] s_end_reg;
  reg [6:0] s_last_reg;

  always @(posedge aclk) begin
    if (!run || load_item) begin
      s_valid_reg <= 7'd0;
    end else begin
      s_valid_reg <= {s_valid_reg[5:0], issue_valid};
    end
    s_sample_reg <= {s_sample_reg[5:0], issue_sample};
    s_end_reg    <= {s_end_reg[5:0], issue_end};
    s_last_reg   <= {s_last_reg[5:0], issue_last};
  end

  // p4: bundle and symbol sums. An accumulator shows its sum two cycles after its last add,
  // so a bundle is finalized two cycles after its end.
  reg  [     COUNT_W-1:0] bundle_count_reg;
  reg  [     COUNT_W-1:0] total_count_reg;
  reg                     end1_reg;
  reg                     last1_reg;
  reg                     last2_reg;
  reg                     fin_valid_reg;
  reg                     fin_total_reg;
  reg                     fin_use_total_reg;
  reg  [     COUNT_W-1:0] fin_count_reg;
  wire [NFIELD*SUM_W-1:0] bundle_sums;
  wire [NFIELD*SUM_W-1:0] total_sums;
  wire [NFIELD*SUM_W-1:0] fin_sums;
  wire                    clear;

  wire                    p3_valid;
  wire                    p3_sample;
  wire                    p3_end;
  wire                    p3_last;

  assign clear     = !run || load_item;
  assign p3_valid  = s_valid_reg[6];
  assign p3_sample = p3_valid && s_sample_reg[6];
  assign p3_end    = p3_valid && s_end_reg[6];
  assign p3_last   = p3_valid && s_last_reg[6];

  genvar k_1;
  generate
    for (k_1 = 0; k_1 < NFIELD; k_1 = k_1 + 1) begin : g_sum
      fi_ls_acc #(
          .WIDTH(SUM_W),
          .LOW_W(SUM_W / 2)
      ) u_bundle (
          .aclk   (aclk),
          .clear  (clear),
          .restart(end1_reg),
          .enable (p3_sample),
          .addend ({{(SUM_W - 33) {p3_field_reg[33*k_1+32]}}, p3_field_reg[33*k_1+:33]}),
          .sum    (bundle_sums[SUM_W*k_1+:SUM_W])
      );

      fi_ls_acc #(
          .WIDTH(SUM_W),
          .LOW_W(SUM_W / 2)
      ) u_total (
          .aclk   (aclk),
          .clear  (clear),
          .restart(1'b0),
          .enable (p3_sample),
          .addend ({{(SUM_W - 33) {p3_field_reg[33*k_1+32]}}, p3_field_reg[33*k_1+:33]}),
          .sum    (total_sums[SUM_W*k_1+:SUM_W])
      );
    end
  endgenerate

  always @(posedge aclk) begin
    if (clear) begin
      bundle_count_reg  <= {COUNT_W{1'b0}};
      total_count_reg   <= {COUNT_W{1'b0}};
      end1_reg          <= 1'b0;
      last1_reg         <= 1'b0;
      last2_reg         <= 1'b0;
      fin_valid_reg     <= 1'b0;
      fin_total_reg     <= 1'b0;
      fin_use_total_reg <= 1'b0;
      fin_count_reg     <= {COUNT_W{1'b0}};
    end else begin
      end1_reg <= p3_end;
      last1_reg <= p3_last;
      last2_reg <= last1_reg;
      total_count_reg <= total_count_reg + {{(COUNT_W - 1) {1'b0}}, p3_sample};
      bundle_count_reg <= (end1_reg ? {COUNT_W{1'b0}} : bundle_count_reg) +
          {{(COUNT_W - 1) {1'b0}}, p3_sample};

      // a bundle without samples takes the sums of the symbol so far
      fin_valid_reg <= last2_reg || end1_reg;
      if (last2_reg) begin
        fin_total_reg     <= 1'b1;
        fin_use_total_reg <= 1'b1;
        fin_count_reg     <= total_count_reg;
      end else begin
        fin_total_reg <= 1'b0;
        fin_use_total_reg <= (bundle_count_reg == {COUNT_W{1'b0}});
        fin_count_reg <= (bundle_count_reg == {COUNT_W{1'b0}}) ? total_count_reg : bundle_count_reg;
      end
    end
  end

  assign fin_sums = fin_use_total_reg ? total_sums : bundle_sums;

  // bundle numbers
  reg [7:0] bundle_index_reg;

  always @(posedge aclk) begin
    if (clear) begin
      bundle_index_reg <= 8'd0;
    end else if (fin_valid_reg && !fin_total_reg) begin
      bundle_index_reg <= bundle_index_reg + 8'd1;
    end
  end

  wire                     total_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the item keeps only the noise variance of the symbol
  wire [`FI_COV_REC_W-1:0] total_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  fi_ls_cov u_cov (
      .aclk       (aclk),
      .run        (run),
      .in_valid   (fin_valid_reg),
      .in_total   (fin_total_reg),
      .in_bundle  (bundle_index_reg),
      .in_sums    (fin_sums),
      .in_count   (fin_count_reg),
      .pscale     (pscale_reg),
      .common_exp (common_exp_reg),
      .cov_valid  (cov_valid),
      .cov_bundle (cov_bundle),
      .cov_rec    (cov_rec),
      .total_valid(total_valid),
      .total_rec  (total_rec)
  );

  // item state
  wire row_end;

  assign row_end = row_valid && take_row && row_last;

  always @(posedge aclk) begin
    if (load_item) begin
      ports_reg       <= rec_data[`FI_RH_PORTS_LSB+:24];
      length_log2_reg <= rec_data[`FI_RH_LENGTH_LSB+:2];
      pscale_reg      <= rec_data[`FI_RH_PSCALE_LSB+:8];
      common_exp_reg  <= rec_data[`FI_RH_EXP_LSB+:`FI_EXP_W];
      first_sc_reg    <= rec_data[`FI_RH_FIRST_LSB+:`FI_SC_W];
      entry_reg       <= rec_data[`FI_RH_ENTRY_LSB+:`FI_ENTRY_W];
    end
    if (total_valid) begin
      noise_reg <= total_rec[`FI_COV_REC_W-1:256];
    end
  end

  always @(posedge aclk) begin
    if (!run) begin
      active_reg     <= 1'b0;
      total_seen_reg <= 1'b0;
      rows_seen_reg  <= 1'b0;
    end else if (load_item) begin
      active_reg     <= 1'b1;
      total_seen_reg <= 1'b0;
      rows_seen_reg  <= rec_data[`FI_RH_TRS];
    end else begin
      if (total_valid) begin
        total_seen_reg <= 1'b1;
      end
      if (row_end) begin
        rows_seen_reg <= 1'b1;
      end
      if (item_done) begin
        active_reg <= 1'b0;
      end
    end
  end

  assign item_done  = active_reg && total_seen_reg && rows_seen_reg;
  assign item_noise = noise_reg;
  assign cov_entry  = entry_reg;

endmodule
