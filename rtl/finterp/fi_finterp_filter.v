`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_finterp_filter #(
    parameter UNIT_W = 11
) (
    input  wire                            aclk,
    input  wire                            run,
    input  wire                            unit_fire,
    input  wire [                     1:0] unit_group,
    input  wire [                     2:0] unit_slot,
    input  wire [`FI_NLINK*`FI_CPLX_W-1:0] unit_data,
    input  wire [                     7:0] layer_group,
    input  wire [                     3:0] layer_on,
    input  wire [             2*96*16-1:0] set_taps,
    input  wire                            issue,
    input  wire                            a_valid,
    input  wire                            a_last,
    input  wire [            `FI_SC_W-1:0] a_sc,
    input  wire [                     8:0] a_eff,
    input  wire [                    20:0] a_pos,
    input  wire [            3*UNIT_W-1:0] a_first,
    input  wire [                    15:0] a_cos,
    input  wire [                    15:0] a_sin,
    output wire                            room,
    output wire                            empty,
    output wire                            row_valid,
    input  wire                            row_ready,
    output wire [            `FI_SC_W-1:0] row_sc,
    output wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h,
    output wire                            row_last
);

  localparam NANT = `FI_NANT;
  localparam NLAYER = `FI_NLAYER;
  localparam NGROUP = 3;
  localparam NTAP = 4;
  localparam SLOTS = 8;
  localparam LINK_W = NANT * `FI_CPLX_W;
  localparam ROW_W = `FI_NLINK * `FI_CPLX_W;
  localparam OUT_LOG2 = 4;
  localparam OUT_W = ROW_W + `FI_SC_W + 1;
  localparam DEPTH = 5;

  localparam [2:0] EFF_HOLD = 3'd0;
  localparam [2:0] EFF_SET_A = 3'd5;
  localparam [2:0] EFF_SET_B = 3'd6;

  `include "fi_finterp_tbl.vh"

  integer l_1;
  integer l_2;
  integer l_3;
  integer l_4;
  integer l_5;
  integer g_5;
  integer t_1;
  integer t_2;
  integer v_1;
  integer v_2;
  integer k_1;

  // unit windows, eight units per layer
  reg [LINK_W-1:0] window_reg[0:NLAYER*SLOTS-1];

  always @(posedge aclk) begin
    for (l_1 = 0; l_1 < NLAYER; l_1 = l_1 + 1) begin
      if (unit_fire && (layer_group[2*l_1+:2] == unit_group)) begin
        window_reg[{l_1[1:0], unit_slot}] <= unit_data[LINK_W*l_1+:LINK_W];
      end
    end
  end

  reg     [             DEPTH-1:0] valid_reg;
  reg     [            OUT_LOG2:0] flight_reg;
  wire    [            OUT_LOG2:0] out_count;
  wire                             out_push;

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
      case (a_eff[3*g_5+:3])
        EFF_HOLD:  coef_next[64*g_5+:64] = {48'd0, 16'h4000};
        EFF_SET_A: coef_next[64*g_5+:64] = set_taps[16*(4*(a_pos[7*g_5+:7]-7'd24))+:64];
        EFF_SET_B: coef_next[64*g_5+:64] = set_taps[16*(96+4*(a_pos[7*g_5+:7]-7'd24))+:64];
        default:   coef_next[64*g_5+:64] = finterp_taps(a_eff[3*g_5+:3], a_pos[7*g_5+:7]);
      endcase
    end
    for (l_2 = 0; l_2 < NLAYER; l_2 = l_2 + 1) begin
      data_group = layer_group[2*l_2+:2];
      for (t = 0; t < NTAP; t = t + 1) begin
        slot = a_first[UNIT_W*data_group+:3] + t[2:0];
        data_next[LINK_W*(NTAP*l_2+t)+:LINK_W] = window_reg[{l_2[1:0], slot}];
      end
    end
  end

  always @(posedge aclk) begin
    b_coef_reg <= coef_next;
    b_data_reg <= data_next;
    b_last_reg <= a_last;
    b_sc_reg   <= a_sc;
    b_cos_reg  <= a_cos;
    b_sin_reg  <= a_sin;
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

  // valid along b .. f
  always @(posedge aclk) begin
    if (!run) begin
      valid_reg  <= {DEPTH{1'b0}};
      flight_reg <= {(OUT_LOG2 + 1) {1'b0}};
    end else begin
      valid_reg  <= {valid_reg[DEPTH-2:0], a_valid};
      flight_reg <= flight_reg + {{OUT_LOG2{1'b0}}, issue} - {{OUT_LOG2{1'b0}}, out_push};
    end
  end

  assign out_push = valid_reg[DEPTH-1];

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

  assign row_h    = out_data[ROW_W-1:0];
  assign row_sc   = out_data[ROW_W+:`FI_SC_W];
  assign row_last = out_data[OUT_W-1];


  // credits for the output fifo
  assign room     = (out_count + flight_reg) < (1 << OUT_LOG2);
  assign empty    = (valid_reg == {DEPTH{1'b0}}) && (out_count == {(OUT_LOG2 + 1) {1'b0}});

endmodule
