`include "fi_defs.vh"
`include "fi_ssb_defs.vh"

module fi_ssb_ls (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 phase_go,
    input  wire [        287:0] cbits,
    input  wire [        287:0] best_bits,
    input  wire                 r_valid,
    input  wire [          2:0] r_kind,
    input  wire [          7:0] r_m,
    input  wire [          2:0] r_w,
    input  wire [`FI_VEC_W-1:0] r_y,
    output wire                 cm_valid,
    output wire [          2:0] cm_kind,
    output wire [`FI_VEC_W-1:0] cm_a,
    output wire [`FI_VEC_W-1:0] cm_b
);

  localparam NANT = `FI_NANT;
  localparam IQ_W = `FI_IQ_W;
  localparam VEC_W = `FI_VEC_W;
  localparam LS_W = IQ_W + 2;
  localparam GRP_W = IQ_W + 4;

  // ls against the dmrs symbol, conj(c) y with c = (1 - 2 c0) + j (1 - 2 c1)
  reg               l_valid_reg;
  reg  [       2:0] l_kind_reg;
  reg  [       2:0] l_w_reg;
  reg  [ VEC_W-1:0] l_y_reg;
  reg  [8*LS_W-1:0] l_u_reg;
  wire [       1:0] cpair;
  wire [     287:0] seq_bits;

  // a shifter rather than a compare chain keeps the select at nine mux levels
  assign seq_bits = (r_kind == `FI_SSB_K_DMRS) ? cbits : best_bits;
  assign cpair    = seq_bits[{r_m, 1'b0}+:2];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      l_valid_reg <= 1'b0;
    end else begin
      l_valid_reg <= r_valid;
    end
  end

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_ls
      wire signed [IQ_W-1:0] y_re;
      wire signed [IQ_W-1:0] y_im;
      wire signed [LS_W-1:0] p_re;
      wire signed [LS_W-1:0] p_im;
      wire signed [LS_W-1:0] q_re;
      wire signed [LS_W-1:0] q_im;

      assign y_re = r_y[2*IQ_W*a+:IQ_W];
      assign y_im = r_y[2*IQ_W*a+IQ_W+:IQ_W];
      assign p_re = cpair[0] ? -fi_ls_ext(y_re) : fi_ls_ext(y_re);
      assign p_im = cpair[1] ? -fi_ls_ext(y_im) : fi_ls_ext(y_im);
      assign q_re = cpair[0] ? -fi_ls_ext(y_im) : fi_ls_ext(y_im);
      assign q_im = cpair[1] ? -fi_ls_ext(y_re) : fi_ls_ext(y_re);

      always @(posedge aclk) begin
        l_u_reg[2*LS_W*a+:LS_W] <= p_re + p_im;
        l_u_reg[2*LS_W*a+LS_W+:LS_W] <= q_re - q_im;
      end
    end
  endgenerate

  function signed [LS_W-1:0] fi_ls_ext;
    input signed [IQ_W-1:0] value;
    begin
      fi_ls_ext = {{(LS_W - IQ_W) {value[IQ_W-1]}}, value};
    end
  endfunction

  always @(posedge aclk) begin
    l_kind_reg <= r_kind;
    l_w_reg    <= r_w;
    l_y_reg    <= r_y;
  end

  // pairing, group sums and channel interpolation into the multiplier
  reg                cm_valid_reg;
  reg  [        2:0] cm_kind_reg;
  reg  [  VEC_W-1:0] cm_a_reg;
  reg  [  VEC_W-1:0] cm_b_reg;
  reg  [  VEC_W-1:0] y0_hold_reg;
  reg  [  VEC_W-1:0] h1_hold_reg;
  reg  [  VEC_W-1:0] hp_reg;
  reg  [  VEC_W-1:0] hc_reg;
  reg  [8*GRP_W-1:0] grp_reg;
  reg  [        1:0] grp_cnt_reg;

  wire [  VEC_W-1:0] half_u;
  wire [  VEC_W-1:0] diff_h;
  wire [  VEC_W-1:0] mean_h;
  wire [  VEC_W-1:0] interp_h;
  wire [8*GRP_W-1:0] grp_sum;
  wire [  VEC_W-1:0] grp_scaled;

  genvar c;
  generate
    for (c = 0; c < 2 * NANT; c = c + 1) begin : g_comp
      wire signed [ LS_W-1:0] u;
      wire signed [ IQ_W-1:0] h1;
      wire signed [ IQ_W-1:0] h3;
      wire signed [ IQ_W-1:0] hp;
      wire signed [ IQ_W-1:0] hc;
      /* verilator lint_off UNUSEDSIGNAL */  // bit 0 is shifted out
      wire signed [   IQ_W:0] d_wide;
      wire signed [   IQ_W:0] m_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      /* verilator lint_off UNUSEDSIGNAL */  // weights sum to four: the shift drops two bits, the top one repeats
      wire signed [IQ_W+2:0] i_wide;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [GRP_W-1:0] g;

      assign u  = l_u_reg[LS_W*c+:LS_W];
      assign h1 = h1_hold_reg[IQ_W*c+:IQ_W];
      assign h3 = half_u[IQ_W*c+:IQ_W];
      assign hp = hp_reg[IQ_W*c+:IQ_W];
      assign hc = hc_reg[IQ_W*c+:IQ_W];

      fi_ssb_sat #(
          .IN_W (LS_W - 1),
          .OUT_W(IQ_W)
      ) u_sat_half (
          .in_data (u[LS_W-1:1]),
          .out_data(half_u[IQ_W*c+:IQ_W])
      );

      assign d_wide = {h1[IQ_W-1], h1} - {h3[IQ_W-1], h3};
      assign m_wide = {h1[IQ_W-1], h1} + {h3[IQ_W-1], h3};
      assign diff_h[IQ_W*c+:IQ_W] = d_wide[IQ_W:1];
      assign mean_h[IQ_W*c+:IQ_W] = m_wide[IQ_W:1];

      assign i_wide = $signed(
          {1'b0, 3'd4 - l_w_reg}
      ) * $signed(
          {{3{hp[IQ_W-1]}}, hp}
      ) + $signed(
          {1'b0, l_w_reg}
      ) * $signed(
          {{3{hc[IQ_W-1]}}, hc}
      );
      assign interp_h[IQ_W*c+:IQ_W] = i_wide[IQ_W+1:2];

      assign g = grp_reg[GRP_W*c+:GRP_W];
      assign grp_sum[GRP_W*c+:GRP_W] = (grp_cnt_reg == 2'd0) ? {{(GRP_W - LS_W) {u[LS_W-1]}}, u} :
          g + {{(GRP_W - LS_W) {u[LS_W-1]}}, u};

      fi_ssb_sat #(
          .IN_W (GRP_W - 3),
          .OUT_W(IQ_W)
      ) u_sat_group (
          .in_data (grp_sum[GRP_W*c+3+:GRP_W-3]),
          .out_data(grp_scaled[IQ_W*c+:IQ_W])
      );
    end
  endgenerate

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      cm_valid_reg <= 1'b0;
      grp_cnt_reg  <= 2'd0;
    end else begin
      cm_valid_reg <= 1'b0;
      if (phase_go) begin
        grp_cnt_reg <= 2'd0;
      end
      if (l_valid_reg) begin
        case (l_kind_reg)
          `FI_SSB_K_SSS2, `FI_SSB_K_NOISE3, `FI_SSB_K_DATA: cm_valid_reg <= 1'b1;
          `FI_SSB_K_DMRS: begin
            grp_cnt_reg  <= grp_cnt_reg + 1'b1;
            cm_valid_reg <= (grp_cnt_reg == 2'd3);
          end
          default: begin
          end
        endcase
      end
    end
  end

  always @(posedge aclk) begin
    if (l_valid_reg) begin
      cm_kind_reg <= l_kind_reg;
      case (l_kind_reg)
        `FI_SSB_K_SSS0: y0_hold_reg <= l_y_reg;
        `FI_SSB_K_SSS2: begin
          cm_a_reg <= l_y_reg;
          cm_b_reg <= y0_hold_reg;
        end
        `FI_SSB_K_DMRS: begin
          grp_reg  <= grp_sum;
          cm_a_reg <= grp_scaled;
          cm_b_reg <= {VEC_W{1'b0}};
        end
        `FI_SSB_K_NOISE1, `FI_SSB_K_OUT1: h1_hold_reg <= half_u;
        `FI_SSB_K_NOISE3: begin
          cm_a_reg <= diff_h;
          cm_b_reg <= mean_h;
        end
        `FI_SSB_K_OUT3: begin
          hp_reg <= hc_reg;
          hc_reg <= mean_h;
        end
        default: begin
          cm_a_reg <= interp_h;
          cm_b_reg <= l_y_reg;
        end
      endcase
    end
  end

  assign cm_valid = cm_valid_reg;
  assign cm_kind  = cm_kind_reg;
  assign cm_a     = cm_a_reg;
  assign cm_b     = cm_b_reg;

endmodule
