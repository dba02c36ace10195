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

  localparam NLAYER = `FI_NLAYER;
  localparam NGROUP = 3;
  localparam UNIT_W = 11;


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

  // header beat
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

  // plan and filter
  wire                     issue;
  wire                     last_issue;
  wire                     plan_busy;
  wire                     unit_space;
  wire [              2:0] unit_slot;
  wire [              1:0] unit_group;
  wire                     room;
  wire                     filter_empty;
  wire                     a_valid;
  wire                     a_last;
  wire [     `FI_SC_W-1:0] a_sc;
  wire [     NGROUP*3-1:0] a_eff;
  wire [     NGROUP*7-1:0] a_pos;
  wire [NGROUP*UNIT_W-1:0] a_first;
  wire [             15:0] a_cos;
  wire [             15:0] a_sin;

  assign unit_group = comb_ctrl[1:0];

  // The header fields also qualify the rows still in the pipeline and the output fifo, so a new
  // header waits until the rows of the last one have left.
  assign hdr_fire   = run && comb_valid && comb_first && !job_reg && !plan_busy && filter_empty;
  assign unit_fire  = run && comb_valid && !comb_first && job_reg && unit_space;
  assign comb_ready = run && (hdr_fire || unit_fire);

  always @(posedge aclk) begin
    if (!run) begin
      job_reg <= 1'b0;
    end else if (hdr_fire) begin
      job_reg <= 1'b1;
    end else if (last_issue) begin
      job_reg <= 1'b0;
    end
  end

  fi_finterp_plan #(
      .UNIT_W(UNIT_W)
  ) u_plan (
      .aclk         (aclk),
      .run          (run),
      .hdr_fire     (hdr_fire),
      .unit_fire    (unit_fire),
      .unit_group   (unit_group),
      .room         (room),
      .kernel       (kernel_reg),
      .span2        (span2),
      .step24       (step24),
      .origin       (origin),
      .group_used   (group_used),
      .nsc          (nsc),
      .prb_start    (prb_start),
      .prb_count    (prb_count),
      .bundle_prb   (bundle_prb),
      .first_seg_prb(first_seg_prb),
      .slope        (slope_reg),
      .issue        (issue),
      .last_issue   (last_issue),
      .busy         (plan_busy),
      .unit_space   (unit_space),
      .unit_slot    (unit_slot),
      .a_valid      (a_valid),
      .a_last       (a_last),
      .a_sc         (a_sc),
      .a_eff        (a_eff),
      .a_pos        (a_pos),
      .a_first      (a_first),
      .a_cos        (a_cos),
      .a_sin        (a_sin)
  );

  fi_finterp_filter #(
      .UNIT_W(UNIT_W)
  ) u_filter (
      .aclk       (aclk),
      .run        (run),
      .unit_fire  (unit_fire),
      .unit_group (unit_group),
      .unit_slot  (unit_slot),
      .unit_data  (comb_data),
      .layer_group(layer_group),
      .layer_on   (layer_on),
      .set_taps   (set_taps_reg),
      .issue      (issue),
      .a_valid    (a_valid),
      .a_last     (a_last),
      .a_sc       (a_sc),
      .a_eff      (a_eff),
      .a_pos      (a_pos),
      .a_first    (a_first),
      .a_cos      (a_cos),
      .a_sin      (a_sin),
      .room       (room),
      .empty      (filter_empty),
      .row_valid  (row_valid),
      .row_ready  (row_ready),
      .row_sc     (row_sc),
      .row_h      (row_h),
      .row_last   (row_last)
  );

  assign row_entry  = entry_reg;
  assign row_exp    = {NLAYER{exp_reg}};
  assign row_rscale = rscale;

endmodule
