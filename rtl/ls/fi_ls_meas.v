`include "fi_defs.vh"
`include "fi_chest_defs.vh"

module fi_ls_meas (
    input  wire                   aclk,
    input  wire                   run,
    input  wire                   start,
    input  wire [            3:0] span,
    input  wire [            3:0] fft_log2,
    input  wire                   scs,
    input  wire [  `FI_EXP_W-1:0] common_exp,
    input  wire [`FI_SLOPE_W-1:0] slope,
    input  wire [           47:0] corr_re,
    input  wire [           47:0] corr_im,
    input  wire [           47:0] corr2_re,
    input  wire [           47:0] corr2_im,
    input  wire [           47:0] cross0_re,
    input  wire [           47:0] cross0_im,
    input  wire [           47:0] cross1_re,
    input  wire [           47:0] cross1_im,
    input  wire [           47:0] power,
    input  wire [           11:0] count,
    input  wire                   cross_valid,
    input  wire [            3:0] distance,
    output wire                   done,
    output wire [`FI_SLOPE_W-1:0] slope_new,
    output wire [           15:0] mean_delay,
    output wire [           15:0] spread,
    output wire [           15:0] first_path,
    output wire [           21:0] rsrp,
    output wire                   cfo_valid,
    output wire [           15:0] cfo,
    output wire [           15:0] doppler
);

  `include "fi_ls_meas_tbl.vh"

  localparam CORDIC_W = 18;
  localparam ANGLE_W = 16;
  localparam SUM_W = 48;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_C1 = 5'd1;
  localparam [4:0] ST_C1_WAIT = 5'd2;
  localparam [4:0] ST_C2 = 5'd3;
  localparam [4:0] ST_C2_WAIT = 5'd4;
  localparam [4:0] ST_SLOPE = 5'd5;
  localparam [4:0] ST_RATIO = 5'd6;
  localparam [4:0] ST_RATIO_WAIT = 5'd7;
  localparam [4:0] ST_SPREAD = 5'd8;
  localparam [4:0] ST_SPREAD_WAIT = 5'd9;
  localparam [4:0] ST_ROOT = 5'd10;
  localparam [4:0] ST_ROOT_WAIT = 5'd11;
  localparam [4:0] ST_RSRP = 5'd12;
  localparam [4:0] ST_RSRP_WAIT = 5'd13;
  localparam [4:0] ST_X0 = 5'd14;
  localparam [4:0] ST_X0_WAIT = 5'd15;
  localparam [4:0] ST_X1 = 5'd16;
  localparam [4:0] ST_X1_WAIT = 5'd17;
  localparam [4:0] ST_RHO = 5'd18;
  localparam [4:0] ST_RHO_WAIT = 5'd19;
  localparam [4:0] ST_TIME_ROOT = 5'd20;
  localparam [4:0] ST_TIME_WAIT = 5'd21;
  localparam [4:0] ST_DONE = 5'd22;

  reg     [         4:0] state_reg;

  // vectoring of one 48-bit complex sum
  reg     [   SUM_W-1:0] vec_re_reg;
  reg     [   SUM_W-1:0] vec_im_reg;
  reg     [         5:0] vec_norm_reg;
  reg                    cordic_start_reg;
  wire                   cordic_valid;
  wire    [CORDIC_W-1:0] cordic_mag;
  /* verilator lint_off UNUSEDSIGNAL */  // the residual y of vectoring mode is not needed
  wire    [CORDIC_W-1:0] cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [ ANGLE_W-1:0] cordic_angle;
  reg     [   SUM_W-1:0] vec_abs_re;
  reg     [   SUM_W-1:0] vec_abs_im;
  reg     [   SUM_W-1:0] vec_big;
  reg     [         5:0] vec_length;
  reg     [         5:0] vec_norm;
  /* verilator lint_off UNUSEDSIGNAL */  // the cordic input keeps the low bits
  reg     [   SUM_W-1:0] vec_x;
  reg     [   SUM_W-1:0] vec_y;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                b;

  always @(*) begin
    vec_abs_re = vec_re_reg[SUM_W-1] ? -vec_re_reg : vec_re_reg;
    vec_abs_im = vec_im_reg[SUM_W-1] ? -vec_im_reg : vec_im_reg;
    vec_big    = (vec_abs_re > vec_abs_im) ? vec_abs_re : vec_abs_im;
    vec_length = 6'd0;
    for (b = 0; b < SUM_W; b = b + 1) begin
      if (vec_big[b]) begin
        vec_length = b[5:0] + 6'd1;
      end
    end
    vec_norm = (vec_length > 6'd16) ? vec_length - 6'd16 : 6'd0;
    vec_x    = $signed(vec_re_reg) >>> vec_norm;
    vec_y    = $signed(vec_im_reg) >>> vec_norm;
  end

  fi_cordic #(
      .W        (CORDIC_W),
      .ITER     (16),
      .ANGLE_W  (ANGLE_W),
      .VECTORING(1)
  ) u_cordic (
      .aclk     (aclk),
      .aresetn  (run),
      .in_valid (cordic_start_reg),
      .x        (vec_x[CORDIC_W-1:0]),
      .y        (vec_y[CORDIC_W-1:0]),
      .angle    ({ANGLE_W{1'b0}}),
      .out_valid(cordic_valid),
      .out_x    (cordic_mag),
      .out_y    (cordic_y),
      .out_angle(cordic_angle)
  );

  // shared divider and square root
  reg         div_start_reg;
  reg  [63:0] div_num_reg;
  reg  [63:0] div_den_reg;
  wire        div_done;
  wire [31:0] div_quot;
  reg         sqrt_start_reg;
  reg  [63:0] sqrt_value_reg;
  wire        sqrt_done;
  wire [31:0] sqrt_root;

  fi_ls_div u_div (
      .aclk       (aclk),
      .run        (run),
      .start      (div_start_reg),
      .numerator  (div_num_reg),
      .denominator(div_den_reg),
      .done       (div_done),
      .quotient   (div_quot)
  );

  fi_ls_sqrt u_sqrt (
      .aclk (aclk),
      .run  (run),
      .start(sqrt_start_reg),
      .value(sqrt_value_reg),
      .done (sqrt_done),
      .root (sqrt_root)
  );

  // results of the vectorings
  reg [ANGLE_W-1:0] angle1_reg;
  reg [CORDIC_W-1:0] mag1_reg;
  reg [5:0] norm1_reg;
  reg [CORDIC_W-1:0] mag2_reg;
  reg [5:0] norm2_reg;
  reg [ANGLE_W-1:0] angle_x0_reg;
  reg [CORDIC_W-1:0] mag_x1_reg;
  reg [5:0] norm_x1_reg;
  reg zero_reg;

  // ratio of two vectored magnitudes, |top| / |bottom| in Q0.16
  reg [63:0] ratio_num;
  reg [63:0] ratio_den;
  reg ratio_full;
  reg [CORDIC_W-1:0] top_mag;
  reg [5:0] top_norm;
  reg [6:0] norm_gap;

  always @(*) begin
    if (state_reg == ST_RATIO) begin
      top_mag  = mag2_reg;
      top_norm = norm2_reg;
    end else begin
      top_mag  = mag_x1_reg;
      top_norm = norm_x1_reg;
    end
    norm_gap   = {1'b0, top_norm} - {1'b0, norm1_reg};
    ratio_full = !norm_gap[6] && (norm_gap > 7'd16);
    if (!norm_gap[6]) begin
      ratio_num = {{(64 - CORDIC_W) {1'b0}}, top_mag} << (7'd16 + norm_gap);
      ratio_den = {{(64 - CORDIC_W) {1'b0}}, mag1_reg};
    end else begin
      ratio_num = {{(64 - CORDIC_W) {1'b0}}, top_mag} << 16;
      ratio_den = {{(64 - CORDIC_W) {1'b0}}, mag1_reg} << (-norm_gap);
    end
  end

  wire [`FI_SLOPE_W-1:0] slope_new_measured;

  // slope, spread and doppler arithmetic
  reg [15:0] ratio_reg;
  reg [31:0] square_reg;
  reg [32:0] spread_num;
  reg [34:0] spread_den;
  reg [`FI_SLOPE_W-1:0] residual_reg;
  reg [`FI_SLOPE_W-1:0] slope_new_reg;
  reg [15:0] mean_reg;
  reg [15:0] spread_reg;
  reg [15:0] first_path_reg;
  reg [21:0] rsrp_reg;
  reg cfo_valid_reg;
  reg [15:0] cfo_reg;
  reg [15:0] doppler_reg;
  reg done_reg;
  reg [33:0] residual_wide;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [`FI_SLOPE_W-1:0] half;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`FI_SLOPE_W+4:0] mean_wide;
  reg [37:0] spread_wide;
  reg [16:0] first_wide;
  reg [5:0] rsrp_length;
  reg [5:0] rsrp_shift;
  reg [7:0] rsrp_exp;
  reg [32:0] cfo_wide;
  reg [16:0] u_value;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [33:0] u_square;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [18:0] v_value;
  reg [63:0] doppler_wide;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [63:0] doppler_round;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slope_new_measured = slope + residual_reg;

  always @(*) begin
    residual_wide = $signed(angle1_reg) * $signed({1'b0, span_recip(span)});
    residual_wide = residual_wide + 34'd2048;
    half = residual_reg + {{(`FI_SLOPE_W - 1) {1'b0}}, 1'b1};
    mean_wide = $signed({{5{slope_new_measured[`FI_SLOPE_W-1]}}, slope_new_measured}) >>>
        (4'd12 - fft_log2);

    spread_num = {1'b1, 32'd0} - {1'b0, square_reg};
    spread_den = {1'b0, square_reg, 2'b00} - 35'h1_0000_0000;

    spread_wide = sqrt_root * delay_scale(span);
    spread_wide = spread_wide + (38'd1 << (5'd23 - {1'b0, fft_log2}));
    spread_wide = spread_wide >> (5'd24 - {1'b0, fft_log2});
    first_wide = {mean_reg[15], mean_reg} - {spread_reg[15], spread_reg};

    rsrp_length = 6'd0;
    for (b = 0; b < 32; b = b + 1) begin
      if (div_quot[b]) begin
        rsrp_length = b[5:0] + 6'd1;
      end
    end
    rsrp_shift = (rsrp_length > 6'd16) ? rsrp_length - 6'd16 : 6'd0;
    rsrp_exp = {common_exp[`FI_EXP_W-1], common_exp[`FI_EXP_W-1], common_exp} +
        {common_exp[`FI_EXP_W-1], common_exp[`FI_EXP_W-1], common_exp} + 8'd4 + {2'd0, rsrp_shift};

    cfo_wide = $signed(angle_x0_reg) * $signed({1'b0, cfo_scale(distance)});
    cfo_wide = cfo_wide + 33'd32768;

    u_value = 17'h10000 - {1'b0, ratio_reg};
    u_square = u_value * u_value;
    v_value = {2'b00, u_value} + {3'd0, u_square[33:18]} + {18'd0, u_square[17]};
    doppler_wide = {sqrt_root[30:0], 1'b0} * doppler_scale(distance, scs);
    doppler_round = doppler_wide + 64'h8000_0000;
  end

  function automatic [15:0] clamp16;
    input [37:0] value;
    begin
      if ($signed(value) > 38'sd32767) begin
        clamp16 = 16'h7fff;
      end else if ($signed(value) < -38'sd32768) begin
        clamp16 = 16'h8000;
      end else begin
        clamp16 = value[15:0];
      end
    end
  endfunction

  always @(posedge aclk) begin
    if (!run) begin
      state_reg        <= ST_IDLE;
      cordic_start_reg <= 1'b0;
      div_start_reg    <= 1'b0;
      sqrt_start_reg   <= 1'b0;
      done_reg         <= 1'b0;
      cfo_valid_reg    <= 1'b0;
    end else begin
      cordic_start_reg <= 1'b0;
      div_start_reg    <= 1'b0;
      sqrt_start_reg   <= 1'b0;
      done_reg         <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            vec_re_reg    <= corr_re;
            vec_im_reg    <= corr_im;
            cfo_valid_reg <= 1'b0;
            cfo_reg       <= 16'd0;
            doppler_reg   <= 16'd0;
            state_reg     <= ST_C1;
          end
        end
        ST_C1: begin
          zero_reg         <= (vec_re_reg == {SUM_W{1'b0}}) && (vec_im_reg == {SUM_W{1'b0}});
          vec_norm_reg     <= vec_norm;
          cordic_start_reg <= 1'b1;
          state_reg        <= ST_C1_WAIT;
        end
        ST_C1_WAIT: begin
          if (cordic_valid) begin
            angle1_reg <= zero_reg ? {ANGLE_W{1'b0}} : cordic_angle;
            mag1_reg   <= zero_reg ? {CORDIC_W{1'b0}} : cordic_mag;
            norm1_reg  <= vec_norm_reg;
            vec_re_reg <= corr2_re;
            vec_im_reg <= corr2_im;
            state_reg  <= ST_C2;
          end
        end
        ST_C2: begin
          zero_reg         <= (vec_re_reg == {SUM_W{1'b0}}) && (vec_im_reg == {SUM_W{1'b0}});
          vec_norm_reg     <= vec_norm;
          cordic_start_reg <= 1'b1;
          state_reg        <= ST_C2_WAIT;
        end
        ST_C2_WAIT: begin
          if (cordic_valid) begin
            mag2_reg     <= zero_reg ? {CORDIC_W{1'b0}} : cordic_mag;
            norm2_reg    <= vec_norm_reg;
            residual_reg <= -residual_wide[12+:`FI_SLOPE_W];
            state_reg    <= ST_SLOPE;
          end
        end
        ST_SLOPE: begin
          slope_new_reg <= slope + {half[`FI_SLOPE_W-1], half[`FI_SLOPE_W-1:1]};
          mean_reg <= clamp16({{(38 - `FI_SLOPE_W - 5) {mean_wide[`FI_SLOPE_W+4]}}, mean_wide});
          state_reg <= ST_RATIO;
        end
        ST_RATIO: begin
          if (mag1_reg == {CORDIC_W{1'b0}}) begin
            spread_reg <= 16'd0;
            state_reg  <= ST_RSRP;
          end else if (ratio_full) begin
            ratio_reg <= 16'hffff;
            state_reg <= ST_SPREAD;
          end else begin
            div_num_reg   <= ratio_num;
            div_den_reg   <= ratio_den;
            div_start_reg <= 1'b1;
            state_reg     <= ST_RATIO_WAIT;
          end
        end
        ST_RATIO_WAIT: begin
          if (div_done) begin
            ratio_reg <= (div_quot > 32'd65535) ? 16'hffff : div_quot[15:0];
            state_reg <= ST_SPREAD;
          end
        end
        ST_SPREAD: begin
          square_reg <= ratio_reg * ratio_reg;
          state_reg  <= ST_SPREAD_WAIT;
        end
        ST_SPREAD_WAIT: begin
          // a lag-2 correlation at or below half the lag-1 one saturates the spread
          if (spread_den[34] || (spread_den == 35'd0)) begin
            sqrt_value_reg <= 64'h0000_ffff_ffff_0000;
            sqrt_start_reg <= 1'b1;
            state_reg      <= ST_ROOT_WAIT;
          end else begin
            div_num_reg   <= {15'd0, spread_num, 16'd0};
            div_den_reg   <= {29'd0, spread_den};
            div_start_reg <= 1'b1;
            state_reg     <= ST_ROOT;
          end
        end
        ST_ROOT: begin
          if (div_done) begin
            sqrt_value_reg <= {16'd0, div_quot, 16'd0};
            sqrt_start_reg <= 1'b1;
            state_reg      <= ST_ROOT_WAIT;
          end
        end
        ST_ROOT_WAIT: begin
          if (sqrt_done) begin
            spread_reg <= clamp16(spread_wide);
            state_reg  <= ST_RSRP;
          end
        end
        ST_RSRP: begin
          first_path_reg <= clamp16({{21{first_wide[16]}}, first_wide});
          div_num_reg    <= {16'd0, power};
          div_den_reg    <= {50'd0, count, 2'b00};
          div_start_reg  <= 1'b1;
          state_reg      <= ST_RSRP_WAIT;
        end
        ST_RSRP_WAIT: begin
          if (div_done) begin
            if (count == 12'd0) begin
              rsrp_reg <= 22'd0;
            end else begin
              rsrp_reg <= {
                ($signed(
                    rsrp_exp
                ) > 8'sd31) ? 6'd31 : ($signed(
                    rsrp_exp
                ) < -8'sd32) ? 6'h20 : rsrp_exp[5:0],
                div_quot[rsrp_shift[4:0]+:16]
              };
            end
            vec_re_reg <= cross0_re;
            vec_im_reg <= cross0_im;
            state_reg  <= cross_valid ? ST_X0 : ST_DONE;
          end
        end
        ST_X0: begin
          zero_reg         <= (vec_re_reg == {SUM_W{1'b0}}) && (vec_im_reg == {SUM_W{1'b0}});
          vec_norm_reg     <= vec_norm;
          cordic_start_reg <= 1'b1;
          state_reg        <= ST_X0_WAIT;
        end
        ST_X0_WAIT: begin
          if (cordic_valid) begin
            angle_x0_reg <= zero_reg ? {ANGLE_W{1'b0}} : cordic_angle;
            vec_re_reg   <= cross1_re;
            vec_im_reg   <= cross1_im;
            state_reg    <= ST_X1;
          end
        end
        ST_X1: begin
          zero_reg         <= (vec_re_reg == {SUM_W{1'b0}}) && (vec_im_reg == {SUM_W{1'b0}});
          vec_norm_reg     <= vec_norm;
          cordic_start_reg <= 1'b1;
          cfo_valid_reg    <= 1'b1;
          cfo_reg          <= clamp16($signed({{5{cfo_wide[32]}}, cfo_wide}) >>> 16);
          state_reg        <= ST_X1_WAIT;
        end
        ST_X1_WAIT: begin
          if (cordic_valid) begin
            mag_x1_reg  <= zero_reg ? {CORDIC_W{1'b0}} : cordic_mag;
            norm_x1_reg <= vec_norm_reg;
            state_reg   <= ST_RHO;
          end
        end
        ST_RHO: begin
          if ((mag1_reg == {CORDIC_W{1'b0}}) || (mag_x1_reg == {CORDIC_W{1'b0}})) begin
            state_reg <= ST_DONE;
          end else if (ratio_full) begin
            ratio_reg <= 16'hffff;
            state_reg <= ST_TIME_ROOT;
          end else begin
            div_num_reg   <= ratio_num;
            div_den_reg   <= ratio_den;
            div_start_reg <= 1'b1;
            state_reg     <= ST_RHO_WAIT;
          end
        end
        ST_RHO_WAIT: begin
          if (div_done) begin
            ratio_reg <= (div_quot > 32'd65535) ? 16'hffff : div_quot[15:0];
            state_reg <= ST_TIME_ROOT;
          end
        end
        ST_TIME_ROOT: begin
          sqrt_value_reg <= {29'd0, v_value, 16'd0};
          sqrt_start_reg <= 1'b1;
          state_reg      <= ST_TIME_WAIT;
        end
        ST_TIME_WAIT: begin
          if (sqrt_done) begin
            doppler_reg <= (doppler_round[63:48] != 16'd0) ? 16'hffff : doppler_round[47:32];
            state_reg   <= ST_DONE;
          end
        end
        default: begin
          done_reg  <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign done       = done_reg;
  assign slope_new  = slope_new_reg;
  assign mean_delay = mean_reg;
  assign spread     = spread_reg;
  assign first_path = first_path_reg;
  assign rsrp       = rsrp_reg;
  assign cfo_valid  = cfo_valid_reg;
  assign cfo        = cfo_reg;
  assign doppler    = doppler_reg;

endmodule
