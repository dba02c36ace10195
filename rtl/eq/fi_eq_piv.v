module fi_eq_piv (
    input  wire               aclk,
    input  wire               aresetn,
    input  wire               in_valid,
    input  wire signed [33:0] in_pivot,
    input  wire signed [33:0] in_floor,
    output wire               out_valid,
    output wire        [15:0] out_recip,
    output wire signed [11:0] out_exp,
    output wire               out_clamp
);

  localparam PIV_W = 34;
  localparam MANT_W = 16;
  localparam EXP_W = 12;
  localparam RECIP_LAT = 5;

  function automatic [5:0] bit_length;
    input [PIV_W-1:0] value;
    integer b;
    reg found;
    begin
      bit_length = 6'd0;
      found = 1'b0;
      for (b = PIV_W - 1; b >= 0; b = b - 1) begin
        if (!found && value[b]) begin
          bit_length = b[5:0] + 6'd1;
          found = 1'b1;
        end
      end
    end
  endfunction

  // stage 1: floor
  reg             valid_1_reg;
  reg [PIV_W-1:0] pivot_1_reg;
  reg             clamp_1_reg;

  always @(posedge aclk) begin
    if (in_pivot < in_floor) begin
      pivot_1_reg <= in_floor;
      clamp_1_reg <= 1'b1;
    end else begin
      pivot_1_reg <= in_pivot;
      clamp_1_reg <= 1'b0;
    end
  end

  // stage 2: mantissa for the reciprocal
  reg                     valid_2_reg;
  reg        [MANT_W-1:0] mant_2_reg;
  reg signed [ EXP_W-1:0] exp_2_reg;
  reg                     clamp_2_reg;

  wire       [       5:0] length;
  /* verilator lint_off UNUSEDSIGNAL */  // only the 16 bits below the top are the mantissa
  wire       [ PIV_W-1:0] up;
  wire       [ PIV_W-1:0] down;
  /* verilator lint_on UNUSEDSIGNAL */

  assign length = bit_length(pivot_1_reg);
  assign up     = pivot_1_reg << (6'd16 - length);
  assign down   = pivot_1_reg >> (length - 6'd16);

  always @(posedge aclk) begin
    if (length >= 6'd16) begin
      mant_2_reg <= down[MANT_W-1:0];
    end else begin
      mant_2_reg <= up[MANT_W-1:0];
    end
    exp_2_reg   <= 12'sd2 - $signed({6'd0, length});
    clamp_2_reg <= clamp_1_reg;
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_1_reg <= 1'b0;
      valid_2_reg <= 1'b0;
    end else begin
      valid_1_reg <= in_valid;
      valid_2_reg <= valid_1_reg;
    end
  end

  fi_recip #(
      .W(MANT_W)
  ) u_recip (
      .aclk     (aclk),
      .aresetn  (aresetn),
      .in_valid (valid_2_reg),
      .in_mant  (mant_2_reg),
      .out_valid(out_valid),
      .out_mant (out_recip)
  );

  fi_eq_dline #(
      .W(EXP_W + 1),
      .N(RECIP_LAT)
  ) u_side (
      .aclk    (aclk),
      .aresetn (aresetn),
      .in_data ({clamp_2_reg, exp_2_reg}),
      .out_data({out_clamp, out_exp})
  );

endmodule
