`include "fi_eq_fields.vh"

module fi_eq_ldl (
    input  wire                                          aclk,
    input  wire                                          aresetn,
    input  wire                                          in_valid,
    input  wire                                          in_four,
    input  wire        [   `FI_NLAYER*`FI_EQ_MANT_W-1:0] in_diag,
    input  wire        [ `FI_EQ_BEAT_OFF*`FI_CPLX_W-1:0] in_off,
    input  wire signed [                 `FI_EQ_S_W-1:0] in_floor,
    output wire                                          out_valid,
    output wire        [   `FI_NLAYER*`FI_EQ_MANT_W-1:0] out_recip,
    output wire        [    `FI_NLAYER*`FI_EQ_EXP_W-1:0] out_exp,
    output wire        [                 `FI_NLAYER-1:0] out_clamp,
    output wire        [`FI_EQ_NOFF*`FI_EQ_X_CPLX_W-1:0] out_x
);

  localparam S_W = `FI_EQ_S_W;
  localparam X_W = `FI_EQ_X_W;
  localparam FRAC = 16;
  localparam MANT_W = `FI_EQ_MANT_W;
  localparam EXP_W = `FI_EQ_EXP_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam STEP_LAT = 13;
  localparam PIV_LAT = 7;
  localparam NSTEP = 3;
  localparam PIV_W = MANT_W + EXP_W + 1;
  localparam BEAT_W = 3 * S_W + 3 * 2 * S_W + 3 * 2 * X_W;
  localparam O_LSB = 3 * S_W;
  localparam X_LSB = O_LSB + 3 * 2 * S_W;
  localparam [S_W-1:0] UNIT_PIVOT = 34'h0_4000_0000;

  function automatic [S_W-1:0] widen;
    input [MANT_W-1:0] value;
    begin
      widen = {{(S_W - MANT_W - FRAC) {value[MANT_W-1]}}, value, {FRAC{1'b0}}};
    end
  endfunction

  // The first beat brings the diagonal and the lower terms (1,0) (2,0) (2,1),
  // the second beat the terms (3,0) (3,1) (3,2). A matrix of two layers has
  // no second beat, its row 3 being the unit row.
  reg [BEAT_W-1:0] beat_first;
  reg [BEAT_W-1:0] beat_row3;
  reg [MANT_W-1:0] diag3_reg;
  reg              second_reg;

  always @(*) begin : beat_loop
    integer slot;
    beat_first = {BEAT_W{1'b0}};
    beat_row3  = {BEAT_W{1'b0}};
    for (slot = 0; slot < 3; slot = slot + 1) begin
      beat_first[slot*S_W+:S_W] = widen(in_diag[slot*MANT_W+:MANT_W]);
      beat_first[O_LSB+slot*2*S_W+:2*S_W] = {
        widen(in_off[slot*CPLX_W+MANT_W+:MANT_W]), widen(in_off[slot*CPLX_W+:MANT_W])
      };
      beat_row3[O_LSB+slot*2*S_W+:2*S_W] = {
        widen(in_off[slot*CPLX_W+MANT_W+:MANT_W]), widen(in_off[slot*CPLX_W+:MANT_W])
      };
    end
    beat_row3[2*S_W+:S_W] = widen(diag3_reg);
  end

  always @(posedge aclk) begin
    diag3_reg <= in_diag[3*MANT_W+:MANT_W];
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      second_reg <= 1'b0;
    end else begin
      second_reg <= in_valid && in_four;
    end
  end

  wire [NSTEP:0] step_valid;
  wire [NSTEP:0] step_second;
  wire [BEAT_W-1:0] step_beat[0:NSTEP];
  wire [S_W-1:0] step_floor[0:NSTEP];
  wire [PIV_W-1:0] step_piv[0:NSTEP-1];

  assign step_valid[0]  = in_valid;
  assign step_second[0] = second_reg;
  assign step_beat[0]   = second_reg ? beat_row3 : beat_first;
  assign step_floor[0]  = in_floor;

  genvar n;
  generate
    for (n = 0; n < NSTEP; n = n + 1) begin : g_step

      fi_eq_ldl_step #(
          .K(n)
      ) u_step (
          .aclk      (aclk),
          .aresetn   (aresetn),
          .in_valid  (step_valid[n]),
          .in_second (step_second[n]),
          .in_beat   (step_beat[n]),
          .in_floor  (step_floor[n]),
          .out_valid (step_valid[n+1]),
          .out_second(step_second[n+1]),
          .out_beat  (step_beat[n+1]),
          .out_floor (step_floor[n+1]),
          .out_recip (step_piv[n][0+:MANT_W]),
          .out_exp   (step_piv[n][MANT_W+:EXP_W]),
          .out_clamp (step_piv[n][MANT_W+EXP_W])
      );

      // every pivot leaves with the last one
      fi_eq_dline #(
          .W(PIV_W),
          .N((NSTEP - 1 - n) * STEP_LAT + 1 + PIV_LAT)
      ) u_piv_wait (
          .aclk    (aclk),
          .aresetn (aresetn),
          .in_data (step_piv[n]),
          .out_data({out_clamp[n], out_exp[n*EXP_W+:EXP_W], out_recip[n*MANT_W+:MANT_W]})
      );

    end
  endgenerate

  // last pivot, from row 3 one cycle after the first beat
  reg            last_valid_reg;
  reg  [S_W-1:0] last_floor_reg;
  wire [S_W-1:0] last_pivot;
  /* verilator lint_off UNUSEDSIGNAL */  // the pipeline valid is the step valid, one cycle on
  wire           last_done;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    last_floor_reg <= step_floor[NSTEP];
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= step_valid[NSTEP];
    end
  end

  assign last_pivot = step_second[NSTEP] ? step_beat[NSTEP][2*S_W+:S_W] : UNIT_PIVOT;

  fi_eq_piv u_last (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (last_valid_reg),
      .in_pivot (last_pivot),
      .in_floor (last_floor_reg),
      .out_valid(last_done),
      .out_recip(out_recip[3*MANT_W+:MANT_W]),
      .out_exp  (out_exp[3*EXP_W+:EXP_W]),
      .out_clamp(out_clamp[3])
  );

  fi_eq_vpipe #(
      .N(PIV_LAT + 1)
  ) u_valid (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (step_valid[NSTEP]),
      .out_valid(out_valid)
  );

  // inverse factor, rows 1 and 2 from the first beat and row 3 from the second
  reg  [3*2*X_W-1:0] x_first_reg;
  wire [3*2*X_W-1:0] x_row3;
  wire [3*2*X_W-1:0] x_first;
  wire [3*2*X_W-1:0] x_last;

  always @(posedge aclk) begin
    x_first_reg <= step_beat[NSTEP][X_LSB+:3*2*X_W];
  end

  assign x_row3 = step_second[NSTEP] ? step_beat[NSTEP][X_LSB+:3*2*X_W] : {(3 * 2 * X_W) {1'b0}};

  fi_eq_dline #(
      .W(6 * 2 * X_W),
      .N(PIV_LAT)
  ) u_x_wait (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({x_row3, x_first_reg}),
      .out_data({x_last, x_first})
  );

  // off_index order (1,0) (2,0) (3,0) (2,1) (3,1) (3,2)
  assign out_x = {
    x_last[2*2*X_W+:2*X_W],
    x_last[1*2*X_W+:2*X_W],
    x_first[2*2*X_W+:2*X_W],
    x_last[0*2*X_W+:2*X_W],
    x_first[1*2*X_W+:2*X_W],
    x_first[0*2*X_W+:2*X_W]
  };

  /* verilator lint_off UNUSEDSIGNAL */  // only the last diagonal value is a pivot after the steps
  wire unused_state;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_state = ^step_beat[NSTEP][0+:2*S_W] ^ ^step_beat[NSTEP][O_LSB+:3*2*S_W];

endmodule
