module fi_ssb_recip #(
    parameter SIDE_W = 8
) (
    input  wire              aclk,
    input  wire              aresetn,
    input  wire              flush,
    input  wire              in_valid,
    input  wire [      15:0] in_mant,
    input  wire [SIDE_W-1:0] in_side,
    output wire              out_valid,
    output wire [      16:0] out_recip,
    output wire [SIDE_W-1:0] out_side
);

  // floor(2^31 / mant) for mant in [2^15, 2^16), one quotient bit a stage;
  // the first 15 bits of the dividend leave a remainder of 2^14
  localparam NSTAGE = 17;
  localparam REM_W = 17;
  localparam QUOT_W = 17;
  localparam [REM_W-1:0] FIRST_REM = 17'd16384;

  reg [NSTAGE-1:0] valid_reg;
  reg [ REM_W-1:0] rem_reg   [0:NSTAGE-1];
  reg [      15:0] mant_reg  [0:NSTAGE-1];
  reg [QUOT_W-1:0] quot_reg  [0:NSTAGE-1];
  reg [SIDE_W-1:0] side_reg  [0:NSTAGE-1];

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      valid_reg <= {NSTAGE{1'b0}};
    end else begin
      valid_reg <= {valid_reg[NSTAGE-2:0], in_valid};
    end
  end

  genvar s;
  generate
    for (s = 0; s < NSTAGE; s = s + 1) begin : g_stage
      wire [ REM_W-1:0] rem_in;
      wire [      15:0] mant_in;
      /* verilator lint_off UNUSEDSIGNAL */  // the top bit is still zero when it would be shifted out
      wire [QUOT_W-1:0] quot_in;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SIDE_W-1:0] side_in;
      wire [   REM_W:0] twice;
      wire              take;

      if (s == 0) begin : g_first
        assign rem_in  = FIRST_REM;
        assign mant_in = in_mant;
        assign quot_in = {QUOT_W{1'b0}};
        assign side_in = in_side;
      end else begin : g_next
        assign rem_in  = rem_reg[s-1];
        assign mant_in = mant_reg[s-1];
        assign quot_in = quot_reg[s-1];
        assign side_in = side_reg[s-1];
      end

      assign twice = {rem_in, 1'b0};
      assign take  = twice >= {2'b00, mant_in};

      always @(posedge aclk) begin
        rem_reg[s]  <= take ? twice[REM_W-1:0] - mant_in : twice[REM_W-1:0];
        mant_reg[s] <= mant_in;
        quot_reg[s] <= {quot_in[QUOT_W-2:0], take};
        side_reg[s] <= side_in;
      end
    end
  endgenerate

  assign out_valid = valid_reg[NSTAGE-1];
  assign out_recip = quot_reg[NSTAGE-1];
  assign out_side  = side_reg[NSTAGE-1];

endmodule
