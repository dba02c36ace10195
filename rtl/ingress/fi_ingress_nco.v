`include "fi_defs.vh"

module fi_ingress_nco #(
    parameter SIDE_W = 38
) (
    input  wire                   aclk,
    input  wire                   aresetn,
    input  wire                   in_valid,
    input  wire [`FI_PHASE_W-1:0] in_phase,
    input  wire [  `FI_VEC_W-1:0] in_data,
    input  wire [     SIDE_W-1:0] in_side,
    output wire                   out_valid,
    output wire [  `FI_VEC_W-1:0] out_data,
    output wire [     SIDE_W-1:0] out_side
);

  `include "fi_ingress_sin_tbl.vh"

  localparam NANT = `FI_NANT;
  localparam IQ_W = `FI_IQ_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam PHASE_W = `FI_PHASE_W;
  localparam ROUND_LSB = 21;
  localparam FINE_W = 16;
  localparam TWO_PI = 17'd51472;
  localparam D_W = 15;
  localparam STAGES = 5;
  localparam signed [IQ_W:0] TRIG_MAX = 17'sd32767;
  localparam signed [IQ_W:0] TRIG_MIN = -17'sd32767;

  // valid, data and side information ride along
  reg  [STAGES-1:0]    valid_reg;
  reg  [`FI_VEC_W-1:0] data_reg [0:STAGES-1];
  reg  [SIDE_W-1:0]    side_reg [0:STAGES+1];

  integer s;

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], in_valid};
    end
  end

  always @(posedge aclk) begin
    data_reg[0] <= in_data;
    side_reg[0] <= in_side;
    for (s = 1; s < STAGES; s = s + 1) begin
      data_reg[s] <= data_reg[s-1];
    end
    for (s = 1; s < STAGES + 2; s = s + 1) begin
      side_reg[s] <= side_reg[s-1];
    end
  end

  // nearest table entry
  reg [PHASE_W-1:0] rounded_reg;

  always @(posedge aclk) begin
    rounded_reg <= in_phase + (32'd1 << ROUND_LSB);
  end

  // table lookup and residual angle
  reg         [          1:0] quadrant_reg;
  reg signed  [     IQ_W-1:0] sin_k_reg;
  reg signed  [     IQ_W-1:0] sin_c_reg;
  reg signed  [FINE_W+17-1:0] fine_reg;

  wire        [          7:0] index;
  wire signed [   FINE_W-1:0] fine;

  assign index = rounded_reg[PHASE_W-3-:8];
  assign fine  = {~rounded_reg[ROUND_LSB], rounded_reg[ROUND_LSB-1-:FINE_W-1]};

  always @(posedge aclk) begin
    quadrant_reg <= rounded_reg[PHASE_W-1-:2];
    sin_k_reg    <= sin_quarter({1'b0, index});
    sin_c_reg    <= sin_quarter(9'd256 - {1'b0, index});
    fine_reg     <= fine * $signed({1'b0, TWO_PI});
  end

  // quadrant mapping
  reg signed [IQ_W-1:0] sa_reg;
  reg signed [IQ_W-1:0] ca_reg;
  reg signed [D_W-1:0] angle_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the rounded-away fraction bits
  wire signed [FINE_W+17-1:0] fine_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fine_rounded = fine_reg + (33'sd1 <<< 16);

  always @(posedge aclk) begin
    angle_reg <= fine_rounded[17+:D_W];
    case (quadrant_reg)
      2'd0: begin
        sa_reg <= sin_k_reg;
        ca_reg <= sin_c_reg;
      end
      2'd1: begin
        sa_reg <= sin_c_reg;
        ca_reg <= -sin_k_reg;
      end
      2'd2: begin
        sa_reg <= -sin_k_reg;
        ca_reg <= -sin_c_reg;
      end
      default: begin
        sa_reg <= -sin_c_reg;
        ca_reg <= sin_k_reg;
      end
    endcase
  end

  // first-order correction
  reg signed [    IQ_W-1:0] sa_1_reg;
  reg signed [    IQ_W-1:0] ca_1_reg;
  reg signed [IQ_W+D_W-1:0] d_cos_reg;
  reg signed [IQ_W+D_W-1:0] d_sin_reg;

  always @(posedge aclk) begin
    sa_1_reg  <= sa_reg;
    ca_1_reg  <= ca_reg;
    d_cos_reg <= angle_reg * ca_reg;
    d_sin_reg <= angle_reg * sa_reg;
  end

  reg signed [IQ_W-1:0] sin_reg;
  reg signed [IQ_W-1:0] cos_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the rounded-away fraction bits
  wire signed [IQ_W+D_W-1:0] d_cos_rounded;
  wire signed [IQ_W+D_W-1:0] d_sin_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [IQ_W:0] sin_sum;
  wire signed [IQ_W:0] cos_sum;

  assign d_cos_rounded = d_cos_reg + (31'sd1 <<< 21);
  assign d_sin_rounded = d_sin_reg + (31'sd1 <<< 21);
  assign sin_sum = {sa_1_reg[IQ_W-1], sa_1_reg} + {{(IQ_W + 1 - (IQ_W + D_W - 22)) {d_cos_rounded[IQ_W+D_W-1]}}, d_cos_rounded[IQ_W+D_W-1:22]};
  assign cos_sum = {ca_1_reg[IQ_W-1], ca_1_reg} - {{(IQ_W + 1 - (IQ_W + D_W - 22)) {d_sin_rounded[IQ_W+D_W-1]}}, d_sin_rounded[IQ_W+D_W-1:22]};

  always @(posedge aclk) begin
    if (sin_sum > TRIG_MAX) begin
      sin_reg <= TRIG_MAX[IQ_W-1:0];
    end else if (sin_sum < TRIG_MIN) begin
      sin_reg <= TRIG_MIN[IQ_W-1:0];
    end else begin
      sin_reg <= sin_sum[IQ_W-1:0];
    end
    if (cos_sum > TRIG_MAX) begin
      cos_reg <= TRIG_MAX[IQ_W-1:0];
    end else if (cos_sum < TRIG_MIN) begin
      cos_reg <= TRIG_MIN[IQ_W-1:0];
    end else begin
      cos_reg <= cos_sum[IQ_W-1:0];
    end
  end

  // x * (cos - j sin) per antenna
  /* verilator lint_off UNUSEDSIGNAL */  // the four multipliers run in lockstep
  wire [NANT-1:0] mul_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_ant
      fi_cmul #(
          .A_W  (IQ_W),
          .B_W  (IQ_W),
          .OUT_W(IQ_W),
          .SHIFT(IQ_W - 1)
      ) u_rotate (
          .aclk     (aclk),
          .aresetn  (aresetn),
          .in_valid (valid_reg[STAGES-1]),
          .a_re     (data_reg[STAGES-1][a*CPLX_W+:IQ_W]),
          .a_im     (data_reg[STAGES-1][a*CPLX_W+IQ_W+:IQ_W]),
          .b_re     (cos_reg),
          .b_im     (sin_reg),
          .conj_b   (1'b1),
          .out_valid(mul_valid[a]),
          .p_re     (out_data[a*CPLX_W+:IQ_W]),
          .p_im     (out_data[a*CPLX_W+IQ_W+:IQ_W])
      );
    end
  endgenerate

  assign out_valid = mul_valid[0];
  assign out_side  = side_reg[STAGES+1];

endmodule
