`include "fi_defs.vh"

module fi_cpml_corr #(
    parameter TAG_W = 30
) (
    input  wire                        aclk,
    input  wire                        aresetn,
    input  wire                        flush,
    input  wire                        wr_en,
    input  wire        [          8:0] wr_addr,
    input  wire        [`FI_VEC_W-1:0] wr_data,
    input  wire                        rq_valid,
    input  wire        [          8:0] rq_addr,
    input  wire        [    TAG_W-1:0] rq_tag,
    input  wire        [`FI_VEC_W-1:0] rq_data,
    output wire                        prod_valid,
    output wire        [    TAG_W-1:0] prod_tag,
    output wire signed [         22:0] prod_re,
    output wire signed [         22:0] prod_im,
    output wire        [         21:0] prod_energy
);

  localparam NANT = `FI_NANT;
  localparam IQ_W = `FI_IQ_W;
  localparam CPLX_W = `FI_CPLX_W;
  localparam RAM_DEPTH = 512;
  localparam RAM_ADDR_W = 9;
  localparam STAGES = 7;
  localparam PROD_W = 2 * IQ_W + 1;
  localparam SQ_W = 2 * IQ_W;
  localparam SUM_W = PROD_W + 2;
  localparam P_SHIFT = 12;
  localparam E_SHIFT = 13;
  localparam P_W = SUM_W - P_SHIFT;
  localparam E_W = SUM_W - E_SHIFT;

  // cp region samples, addressed by the sample index modulo 512
  wire [`FI_VEC_W-1:0] ram_rd_data;

  fi_ram_1r1w #(
      .WIDTH (`FI_VEC_W),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_samples (
      .aclk   (aclk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rq_valid),
      .rd_addr(rq_addr),
      .rd_data(ram_rd_data)
  );

  // valid and tag pipeline
  reg     [   STAGES-1:0] valid_reg;
  reg     [    TAG_W-1:0] tag_reg   [0:STAGES-1];
  reg     [`FI_VEC_W-1:0] late_reg;

  integer                 s;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], rq_valid};
    end
  end

  always @(posedge aclk) begin
    tag_reg[0] <= rq_tag;
    for (s = 1; s < STAGES; s = s + 1) begin
      tag_reg[s] <= tag_reg[s-1];
    end
    late_reg <= rq_data;
  end

  // per-antenna lag products and energies
  /* verilator lint_off UNUSEDSIGNAL */  // lag valid equals the local pipeline valid
  wire        [  NANT-1:0] lag_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] lag_re          [  0:NANT-1];
  wire signed [PROD_W-1:0] lag_im          [  0:NANT-1];
  reg         [  SQ_W-1:0] sq_reg          [0:4*NANT-1];
  reg         [  SQ_W-1:0] early_energy_reg[  0:NANT-1];
  reg         [  SQ_W-1:0] late_energy_reg [  0:NANT-1];
  reg         [    SQ_W:0] ant_energy_reg  [  0:NANT-1];

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_ant
      wire signed [IQ_W-1:0] early_re;
      wire signed [IQ_W-1:0] early_im;
      wire signed [IQ_W-1:0] late_re;
      wire signed [IQ_W-1:0] late_im;
      wire signed [SQ_W-1:0] early_re_sq;
      wire signed [SQ_W-1:0] early_im_sq;
      wire signed [SQ_W-1:0] late_re_sq;
      wire signed [SQ_W-1:0] late_im_sq;

      assign early_re = ram_rd_data[a*CPLX_W+:IQ_W];
      assign early_im = ram_rd_data[a*CPLX_W+IQ_W+:IQ_W];
      assign late_re = late_reg[a*CPLX_W+:IQ_W];
      assign late_im = late_reg[a*CPLX_W+IQ_W+:IQ_W];

      assign early_re_sq = early_re * early_re;
      assign early_im_sq = early_im * early_im;
      assign late_re_sq = late_re * late_re;
      assign late_im_sq = late_im * late_im;

      fi_cmul #(
          .A_W  (IQ_W),
          .B_W  (IQ_W),
          .OUT_W(PROD_W),
          .SHIFT(0)
      ) u_lag (
          .aclk     (aclk),
          .aresetn  (aresetn),
          .in_valid (valid_reg[0]),
          .a_re     (early_re),
          .a_im     (early_im),
          .b_re     (late_re),
          .b_im     (late_im),
          .conj_b   (1'b1),
          .out_valid(lag_valid[a]),
          .p_re     (lag_re[a]),
          .p_im     (lag_im[a])
      );

      always @(posedge aclk) begin
        sq_reg[4*a]         <= early_re_sq;
        sq_reg[4*a+1]       <= early_im_sq;
        sq_reg[4*a+2]       <= late_re_sq;
        sq_reg[4*a+3]       <= late_im_sq;
        early_energy_reg[a] <= sq_reg[4*a] + sq_reg[4*a+1];
        late_energy_reg[a]  <= sq_reg[4*a+2] + sq_reg[4*a+3];
        ant_energy_reg[a]   <= {1'b0, early_energy_reg[a]} + {1'b0, late_energy_reg[a]};
      end
    end
  endgenerate

  // sums over the antennas
  reg signed  [SUM_W-2:0] pair_re_reg      [0:1];
  reg signed  [SUM_W-2:0] pair_im_reg      [0:1];
  reg signed  [SUM_W-1:0] total_re_reg;
  reg signed  [SUM_W-1:0] total_im_reg;
  reg         [SUM_W-2:0] energy_pair_reg  [0:1];
  reg         [SUM_W-1:0] energy_total_reg;
  reg signed  [  P_W-1:0] round_re_reg;
  reg signed  [  P_W-1:0] round_im_reg;
  reg signed  [  P_W-1:0] out_re_reg;
  reg signed  [  P_W-1:0] out_im_reg;
  reg         [  E_W-1:0] out_energy_reg;

  /* verilator lint_off UNUSEDSIGNAL */  // the rounded-away fraction bits
  wire signed [SUM_W-1:0] total_re_rounded;
  wire signed [SUM_W-1:0] total_im_rounded;
  wire        [SUM_W-1:0] energy_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  assign total_re_rounded = total_re_reg + (1 <<< (P_SHIFT - 1));
  assign total_im_rounded = total_im_reg + (1 <<< (P_SHIFT - 1));
  assign energy_rounded   = energy_total_reg + (1 << (E_SHIFT - 1));

  always @(posedge aclk) begin
    pair_re_reg[0]     <= lag_re[0] + lag_re[1];
    pair_re_reg[1]     <= lag_re[2] + lag_re[3];
    pair_im_reg[0]     <= lag_im[0] + lag_im[1];
    pair_im_reg[1]     <= lag_im[2] + lag_im[3];
    total_re_reg       <= pair_re_reg[0] + pair_re_reg[1];
    total_im_reg       <= pair_im_reg[0] + pair_im_reg[1];
    round_re_reg       <= total_re_rounded[SUM_W-1:P_SHIFT];
    round_im_reg       <= total_im_rounded[SUM_W-1:P_SHIFT];
    out_re_reg         <= round_re_reg;
    out_im_reg         <= round_im_reg;

    energy_pair_reg[0] <= ant_energy_reg[0] + ant_energy_reg[1];
    energy_pair_reg[1] <= ant_energy_reg[2] + ant_energy_reg[3];
    energy_total_reg   <= energy_pair_reg[0] + energy_pair_reg[1];
    out_energy_reg     <= energy_rounded[SUM_W-1:E_SHIFT];
  end

  assign prod_valid  = valid_reg[STAGES-1];
  assign prod_tag    = tag_reg[STAGES-1];
  assign prod_re     = out_re_reg;
  assign prod_im     = out_im_reg;
  assign prod_energy = out_energy_reg;

endmodule
