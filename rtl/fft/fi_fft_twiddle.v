module fi_fft_twiddle #(
    parameter STAGE      = 1,
    parameter IN_W       = 18,
    parameter OUT_W      = 18,
    parameter DELAY_LOG2 = 11 - STAGE
) (
    input  wire                  aclk,
    input  wire                  aresetn,
    input  wire                  flush,
    input  wire                  single,
    input  wire                  in_valid,
    input  wire                  in_tag,
    input  wire [DELAY_LOG2+1:0] in_pos,
    input  wire [    8*IN_W-1:0] in_data,
    output wire                  out_valid,
    output wire                  out_tag,
    output wire [   8*OUT_W-1:0] out_data
);

  localparam ANGLE_W = 12;
  localparam TERM_W = DELAY_LOG2 + 2;
  localparam NANT = 4;
  localparam LATENCY = 6;

  // twiddle angle from the output position
  wire [DELAY_LOG2-1:0] offset;
  wire                  upper;
  wire [           1:0] quarter;
  wire [    TERM_W-1:0] single_term;
  wire [    TERM_W-1:0] once;
  wire [    TERM_W-1:0] twice;
  reg  [    TERM_W-1:0] term;
  wire [   ANGLE_W-1:0] angle;

  assign offset      = in_pos[DELAY_LOG2-1:0];
  assign upper       = in_pos[DELAY_LOG2];
  assign quarter     = in_pos[DELAY_LOG2+1:DELAY_LOG2];
  assign once        = {2'b00, offset};
  assign twice       = {1'b0, offset, 1'b0};
  assign single_term = upper ? {once[TERM_W-2:0], 1'b0} : {TERM_W{1'b0}};

  // factors 0, 2, 1, 3 by quarter
  always @(*) begin
    case (quarter)
      2'd0: term = {TERM_W{1'b0}};
      2'd1: term = twice;
      2'd2: term = once;
      default: term = once + twice;
    endcase
    if (single) begin
      term = single_term;
    end
  end

  // the single stage scales by 2^STAGE, a paired one by 2^(STAGE-1)
  generate
    if (STAGE == 1) begin : g_unscaled
      assign angle = term;
    end else begin : g_scaled
      assign angle = {term, {(STAGE - 1) {1'b0}}};
    end
  endgenerate

  wire signed [15:0] cos;
  wire signed [15:0] sin;

  fi_fft_sincos u_sincos (
      .aclk (aclk),
      .angle(angle),
      .cos  (cos),
      .sin  (sin)
  );

  // data waits for the table
  reg [8*IN_W-1:0] wait1_reg;
  reg [8*IN_W-1:0] wait2_reg;

  always @(posedge aclk) begin
    wait1_reg <= in_data;
    wait2_reg <= wait1_reg;
  end

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_ant
      fi_fft_twmul #(
          .IN_W (IN_W),
          .OUT_W(OUT_W)
      ) u_mul (
          .aclk  (aclk),
          .in_re (wait2_reg[(2*a)*IN_W+:IN_W]),
          .in_im (wait2_reg[(2*a+1)*IN_W+:IN_W]),
          .cos   (cos),
          .sin   (sin),
          .out_re(out_data[(2*a)*OUT_W+:OUT_W]),
          .out_im(out_data[(2*a+1)*OUT_W+:OUT_W])
      );
    end
  endgenerate

  // valid and tag
  reg [LATENCY-1:0] valid_reg;
  reg [LATENCY-1:0] tag_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_reg <= {LATENCY{1'b0}};
      tag_reg   <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
      tag_reg   <= {tag_reg[LATENCY-2:0], in_valid && in_tag};
    end
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_tag   = tag_reg[LATENCY-1];

endmodule
