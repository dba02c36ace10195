module fi_eq_ldl (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   in_valid,
    input  wire        [4*16-1:0] in_diag,
    input  wire        [6*32-1:0] in_off,
    input  wire signed [    33:0] in_floor,
    output wire                   out_valid,
    output wire        [4*16-1:0] out_recip,
    output wire        [4*12-1:0] out_exp,
    output wire        [     3:0] out_clamp,
    output wire        [6*64-1:0] out_x
);

  localparam S_W = 34;
  localparam FRAC = 16;
  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam STEP_LAT = 13;
  localparam PIV_LAT = 7;
  localparam NSTEP = 3;
  localparam PIV_W = MANT_W + EXP_W + 1;

  // working matrix with 16 fraction bits, inverse factor starts at zero
  wire [  4*S_W-1:0] diag_wide;
  wire [6*2*S_W-1:0] off_wide;

  genvar n;
  generate
    for (n = 0; n < 4; n = n + 1) begin : g_diag
      assign diag_wide[n*S_W+:S_W] = {
        {(S_W - MANT_W - FRAC) {in_diag[n*MANT_W+MANT_W-1]}},
        in_diag[n*MANT_W+:MANT_W],
        {FRAC{1'b0}}
      };
    end
    for (n = 0; n < 12; n = n + 1) begin : g_off
      assign off_wide[n*S_W+:S_W] = {
        {(S_W - MANT_W - FRAC) {in_off[n*MANT_W+MANT_W-1]}}, in_off[n*MANT_W+:MANT_W], {FRAC{1'b0}}
      };
    end
  endgenerate

  wire [NSTEP:0] step_valid;
  wire [4*S_W-1:0] step_diag[0:NSTEP];
  wire [6*2*S_W-1:0] step_off[0:NSTEP];
  wire [6*64-1:0] step_x[0:NSTEP];
  wire [S_W-1:0] step_floor[0:NSTEP];
  wire [PIV_W-1:0] step_piv[0:NSTEP-1];

  assign step_valid[0] = in_valid;
  assign step_diag[0]  = diag_wide;
  assign step_off[0]   = off_wide;
  assign step_x[0]     = {(6 * 64) {1'b0}};
  assign step_floor[0] = in_floor;

  generate
    for (n = 0; n < NSTEP; n = n + 1) begin : g_step

      fi_eq_ldl_step #(
          .K(n)
      ) u_step (
          .aclk     (aclk),
          .aresetn  (aresetn),
          .in_valid (step_valid[n]),
          .in_diag  (step_diag[n]),
          .in_off   (step_off[n]),
          .in_x     (step_x[n]),
          .in_floor (step_floor[n]),
          .out_valid(step_valid[n+1]),
          .out_diag (step_diag[n+1]),
          .out_off  (step_off[n+1]),
          .out_x    (step_x[n+1]),
          .out_floor(step_floor[n+1]),
          .out_recip(step_piv[n][0+:MANT_W]),
          .out_exp  (step_piv[n][MANT_W+:EXP_W]),
          .out_clamp(step_piv[n][MANT_W+EXP_W])
      );

      // every pivot leaves with the last one
      fi_eq_dline #(
          .W(PIV_W),
          .N((NSTEP - 1 - n) * STEP_LAT + PIV_LAT)
      ) u_piv_wait (
          .aclk    (aclk),
          .aresetn (aresetn),
          .in_data (step_piv[n]),
          .out_data({out_clamp[n], out_exp[n*EXP_W+:EXP_W], out_recip[n*MANT_W+:MANT_W]})
      );

    end
  endgenerate

  // last pivot
  fi_eq_piv u_last (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (step_valid[NSTEP]),
      .in_pivot (step_diag[NSTEP][3*S_W+:S_W]),
      .in_floor (step_floor[NSTEP]),
      .out_valid(out_valid),
      .out_recip(out_recip[3*MANT_W+:MANT_W]),
      .out_exp  (out_exp[3*EXP_W+:EXP_W]),
      .out_clamp(out_clamp[3])
  );

  fi_eq_dline #(
      .W(6 * 64),
      .N(PIV_LAT)
  ) u_x_wait (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data (step_x[NSTEP]),
      .out_data(out_x)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // only the last diagonal value is a pivot after the steps
  wire unused_state;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_state = ^step_diag[NSTEP][0+:3*S_W] ^ ^step_off[NSTEP];

endmodule
