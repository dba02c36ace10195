module fi_cordic #(
    parameter W         = 18,
    parameter ITER      = 16,
    parameter ANGLE_W   = 16,
    parameter VECTORING = 0
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    input  wire                      in_valid,
    input  wire signed [      W-1:0] x,
    input  wire signed [      W-1:0] y,
    input  wire        [ANGLE_W-1:0] angle,
    output wire                      out_valid,
    output wire        [      W-1:0] out_x,
    output wire signed [      W-1:0] out_y,
    output wire        [ANGLE_W-1:0] out_angle
);

  `include "fi_cordic_tbl.vh"

  function integer log2_ceil;
    input integer value;
    integer bits;
    begin
      bits = 0;
      while ((1 << bits) < value) begin
        bits = bits + 1;
      end
      log2_ceil = bits;
    end
  endfunction

  // guard bits below the input lsb and below the angle lsb
  localparam GUARD = log2_ceil(ITER) + 1;
  localparam ANGLE_GUARD = log2_ceil(ITER) + 1;
  localparam XW = W + 2 + GUARD;
  localparam ZW = ANGLE_W + ANGLE_GUARD;
  localparam GAIN_W = W + 1;
  localparam PROD_W = XW + GAIN_W;
  localparam DROP = GUARD + GAIN_W;
  localparam SCALED_W = PROD_W - DROP;
  localparam LATENCY = ITER + 3;

  localparam [GAIN_W-1:0] INV_GAIN = gain_value(ITER);
  localparam signed [SCALED_W-1:0] OUT_MAX = {{(SCALED_W - W + 1) {1'b0}}, {(W - 1) {1'b1}}};
  localparam signed [SCALED_W-1:0] OUT_MIN = ~OUT_MAX;
  localparam [SCALED_W-1:0] MAG_MAX = {{(SCALED_W - W) {1'b0}}, {W{1'b1}}};

  // 1/K in Q0.GAIN_W, rounded to nearest
  function [GAIN_W-1:0] gain_value;
    input integer count;
    reg [63:0] wide;
    begin
      wide = {32'd0, cordic_inv_gain(count)};
      wide = (wide + (64'd1 << (31 - GAIN_W))) >> (32 - GAIN_W);
      gain_value = wide[GAIN_W-1:0];
    end
  endfunction

  // atan(2^-i) in units of 2^-ZW turn, rounded to nearest
  function [ZW-1:0] atan_value;
    input integer index;
    reg [63:0] wide;
    begin
      wide = {32'd0, cordic_atan(index)};
      wide = (wide + (64'd1 << (31 - ZW))) >> (32 - ZW);
      atan_value = wide[ZW-1:0];
    end
  endfunction

  wire        [(ITER+1)*XW-1:0] x_chain;
  wire        [(ITER+1)*XW-1:0] y_chain;
  wire        [(ITER+1)*ZW-1:0] z_chain;
  wire        [         ITER:0] valid_chain;

  // pre-rotation
  reg                           valid_0_reg;
  reg signed  [         XW-1:0] x_0_reg;
  reg signed  [         XW-1:0] y_0_reg;
  reg signed  [         ZW-1:0] z_0_reg;

  wire signed [         XW-1:0] x_ext;
  wire signed [         XW-1:0] y_ext;
  wire signed [         XW-1:0] x_neg;
  wire signed [         XW-1:0] y_neg;

  assign x_ext = {{2{x[W-1]}}, x, {GUARD{1'b0}}};
  assign y_ext = {{2{y[W-1]}}, y, {GUARD{1'b0}}};
  assign x_neg = -x_ext;
  assign y_neg = -y_ext;

  generate
    if (VECTORING != 0) begin : g_pre_vector

      // the left half-plane is turned by half a turn, and the angle input
      // is an offset added to the result
      always @(posedge aclk) begin
        if (x[W-1]) begin
          x_0_reg <= x_neg;
          y_0_reg <= y_neg;
        end else begin
          x_0_reg <= x_ext;
          y_0_reg <= y_ext;
        end
        z_0_reg <= {angle[ANGLE_W-1] ^ x[W-1], angle[ANGLE_W-2:0], {ANGLE_GUARD{1'b0}}};
      end

    end else begin : g_pre_rotate

      wire [        1:0] quadrant;
      wire [ANGLE_W-1:0] residual;

      // nearest quarter turn, leaving at most an eighth of a turn
      assign quadrant = angle[ANGLE_W-1-:2] + {1'b0, angle[ANGLE_W-3]};
      assign residual = angle - {quadrant, {(ANGLE_W - 2) {1'b0}}};

      always @(posedge aclk) begin
        case (quadrant)
          2'd0: begin
            x_0_reg <= x_ext;
            y_0_reg <= y_ext;
          end
          2'd1: begin
            x_0_reg <= y_neg;
            y_0_reg <= x_ext;
          end
          2'd2: begin
            x_0_reg <= x_neg;
            y_0_reg <= y_neg;
          end
          default: begin
            x_0_reg <= y_ext;
            y_0_reg <= x_neg;
          end
        endcase
        z_0_reg <= {residual, {ANGLE_GUARD{1'b0}}};
      end

    end
  endgenerate

  assign x_chain[0+:XW] = x_0_reg;
  assign y_chain[0+:XW] = y_0_reg;
  assign z_chain[0+:ZW] = z_0_reg;
  assign valid_chain[0] = valid_0_reg;

  // micro-rotations
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      localparam [ZW-1:0] ATAN = atan_value(i);

      reg                  valid_reg;
      reg signed  [XW-1:0] x_reg;
      reg signed  [XW-1:0] y_reg;
      reg signed  [ZW-1:0] z_reg;

      wire signed [XW-1:0] x_in;
      wire signed [XW-1:0] y_in;
      wire signed [ZW-1:0] z_in;
      wire signed [XW-1:0] x_shift;
      wire signed [XW-1:0] y_shift;
      wire                 turn_up;

      assign x_in = x_chain[i*XW+:XW];
      assign y_in = y_chain[i*XW+:XW];
      assign z_in = z_chain[i*ZW+:ZW];
      assign x_shift = x_in >>> i;
      assign y_shift = y_in >>> i;

      if (VECTORING != 0) begin : g_vector
        assign turn_up = y_in[XW-1];
      end else begin : g_rotate
        assign turn_up = !z_in[ZW-1];
      end

      always @(posedge aclk) begin
        if (turn_up) begin
          x_reg <= x_in - y_shift;
          y_reg <= y_in + x_shift;
          z_reg <= z_in - ATAN;
        end else begin
          x_reg <= x_in + y_shift;
          y_reg <= y_in - x_shift;
          z_reg <= z_in + ATAN;
        end
      end

      always @(posedge aclk) begin
        if (!aresetn) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_chain[i];
        end
      end

      assign x_chain[(i+1)*XW+:XW] = x_reg;
      assign y_chain[(i+1)*XW+:XW] = y_reg;
      assign z_chain[(i+1)*ZW+:ZW] = z_reg;
      assign valid_chain[i+1] = valid_reg;
    end
  endgenerate

  // gain compensation
  reg                        valid_g_reg;
  reg signed  [  PROD_W-1:0] x_g_reg;
  reg signed  [  PROD_W-1:0] y_g_reg;
  reg signed  [      ZW-1:0] z_g_reg;

  // rounding and saturation
  reg                        valid_o_reg;
  reg         [       W-1:0] x_o_reg;
  reg signed  [       W-1:0] y_o_reg;
  reg         [ ANGLE_W-1:0] angle_o_reg;

  wire signed [    GAIN_W:0] gain_signed;
  /* verilator lint_off UNUSEDSIGNAL */  // the guard and gain fraction bits are rounded away
  wire signed [  PROD_W-1:0] x_round;
  wire signed [  PROD_W-1:0] y_round;
  wire signed [      ZW-1:0] z_round;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SCALED_W-1:0] x_scaled;
  wire signed [SCALED_W-1:0] y_scaled;

  wire signed [      XW-1:0] x_last;
  wire signed [      XW-1:0] y_last;

  assign gain_signed = {1'b0, INV_GAIN};
  assign x_last = x_chain[ITER*XW+:XW];
  assign y_last = y_chain[ITER*XW+:XW];

  always @(posedge aclk) begin
    x_g_reg <= x_last * gain_signed;
    y_g_reg <= y_last * gain_signed;
    z_g_reg <= z_chain[ITER*ZW+:ZW];
  end

  assign x_round  = x_g_reg + ({{(PROD_W - 1) {1'b0}}, 1'b1} <<< (DROP - 1));
  assign y_round  = y_g_reg + ({{(PROD_W - 1) {1'b0}}, 1'b1} <<< (DROP - 1));
  assign z_round  = z_g_reg + ({{(ZW - 1) {1'b0}}, 1'b1} <<< (ANGLE_GUARD - 1));
  assign x_scaled = x_round[PROD_W-1:DROP];
  assign y_scaled = y_round[PROD_W-1:DROP];

  generate
    if (VECTORING != 0) begin : g_out_vector

      // the magnitude is unsigned and needs no saturation below 2^W
      always @(posedge aclk) begin
        if (x_scaled > $signed(MAG_MAX)) begin
          x_o_reg <= MAG_MAX[W-1:0];
        end else begin
          x_o_reg <= x_scaled[W-1:0];
        end
        angle_o_reg <= z_round[ZW-1:ANGLE_GUARD];
      end

    end else begin : g_out_rotate

      // the input angle is passed along
      reg [(LATENCY-1)*ANGLE_W-1:0] angle_delay_reg;

      always @(posedge aclk) begin
        angle_delay_reg <= {angle_delay_reg[(LATENCY-2)*ANGLE_W-1:0], angle};
        if (x_scaled > OUT_MAX) begin
          x_o_reg <= OUT_MAX[W-1:0];
        end else if (x_scaled < OUT_MIN) begin
          x_o_reg <= OUT_MIN[W-1:0];
        end else begin
          x_o_reg <= x_scaled[W-1:0];
        end
        angle_o_reg <= angle_delay_reg[(LATENCY-1)*ANGLE_W-1-:ANGLE_W];
      end

    end
  endgenerate

  always @(posedge aclk) begin
    if (y_scaled > OUT_MAX) begin
      y_o_reg <= OUT_MAX[W-1:0];
    end else if (y_scaled < OUT_MIN) begin
      y_o_reg <= OUT_MIN[W-1:0];
    end else begin
      y_o_reg <= y_scaled[W-1:0];
    end
  end

  always @(posedge aclk) begin
    if (!aresetn) begin
      valid_0_reg <= 1'b0;
      valid_g_reg <= 1'b0;
      valid_o_reg <= 1'b0;
    end else begin
      valid_0_reg <= in_valid;
      valid_g_reg <= valid_chain[ITER];
      valid_o_reg <= valid_g_reg;
    end
  end

  assign out_valid = valid_o_reg;
  assign out_x     = x_o_reg;
  assign out_y     = y_o_reg;
  assign out_angle = angle_o_reg;

endmodule
