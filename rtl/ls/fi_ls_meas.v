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
    input  wire [           47:0] corr1s_re,
    input  wire [           47:0] corr1s_im,
    input  wire [           47:0] cross0_re,
    input  wire [           47:0] cross0_im,
    input  wire [           47:0] cross1_re,
    input  wire [           47:0] cross1_im,
    input  wire [           47:0] power,
    input  wire [           11:0] count,
    input  wire                   cross_valid,
    input  wire [  `FI_EXP_W-1:0] kept_exp,
    input  wire [            3:0] distance,
    output wire                   done,
    output wire                   slope_valid,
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
  `include "fi_ls_len.vh"

  localparam CORDIC_W = 18;
  localparam ANGLE_W = 16;
  localparam SUM_W = 48;
  localparam HALF_W = SUM_W / 2;
  localparam PREP = 6;
  localparam SETTLE = 3'd6;
  localparam SHIFT_W = 8;
  localparam [SHIFT_W-1:0] RATIO_FRAC = 8'd16;
  localparam signed [SHIFT_W-1:0] SHIFT_FULL = 8'sd34;
  localparam signed [SHIFT_W-1:0] SHIFT_ZERO = -8'sd18;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_C1 = 5'd1;
  localparam [4:0] ST_C1_WAIT = 5'd2;
  localparam [4:0] ST_C2 = 5'd3;
  localparam [4:0] ST_C2_WAIT = 5'd4;
  localparam [4:0] ST_C1S = 5'd5;
  localparam [4:0] ST_C1S_WAIT = 5'd6;
  localparam [4:0] ST_SLOPE = 5'd7;
  localparam [4:0] ST_RATIO = 5'd8;
  localparam [4:0] ST_RATIO_WAIT = 5'd9;
  localparam [4:0] ST_SPREAD = 5'd10;
  localparam [4:0] ST_SPREAD_WAIT = 5'd11;
  localparam [4:0] ST_ROOT = 5'd12;
  localparam [4:0] ST_ROOT_WAIT = 5'd13;
  localparam [4:0] ST_SPREAD_OUT = 5'd14;
  localparam [4:0] ST_RSRP = 5'd15;
  localparam [4:0] ST_RSRP_WAIT = 5'd16;
  localparam [4:0] ST_RSRP_OUT = 5'd17;
  localparam [4:0] ST_X0 = 5'd18;
  localparam [4:0] ST_X0_WAIT = 5'd19;
  localparam [4:0] ST_X1 = 5'd20;
  localparam [4:0] ST_X1_WAIT = 5'd21;
  localparam [4:0] ST_RHO = 5'd22;
  localparam [4:0] ST_RHO_WAIT = 5'd23;
  localparam [4:0] ST_TIME_ROOT = 5'd24;
  localparam [4:0] ST_TIME_WAIT = 5'd25;
  localparam [4:0] ST_DOPPLER_OUT = 5'd26;
  localparam [4:0] ST_DONE = 5'd27;

  reg  [            4:0] state_reg;
  reg  [            2:0] settle_reg;
  wire                   settled;

  // the item's inputs, taken at start because the front end moves on to the next item
  reg  [            3:0] span_reg;
  reg  [            3:0] fft_log2_reg;
  reg                    scs_reg;
  reg  [  `FI_EXP_W-1:0] common_exp_reg;
  reg  [`FI_SLOPE_W-1:0] slope_reg;
  reg  [           47:0] corr2_re_reg;
  reg  [           47:0] corr2_im_reg;
  reg  [           47:0] corr1s_re_reg;
  reg  [           47:0] corr1s_im_reg;
  reg  [           47:0] cross0_re_reg;
  reg  [           47:0] cross0_im_reg;
  reg  [           47:0] cross1_re_reg;
  reg  [           47:0] cross1_im_reg;
  reg  [           47:0] power_reg;
  reg  [           11:0] count_reg;
  reg                    cross_valid_reg;
  reg  [    SHIFT_W-1:0] rho_base_reg;
  reg  [            3:0] distance_reg;
  wire [    SHIFT_W-1:0] rho_base;

  // power of two of the doppler ratio before the vectorings, as the kept units are in the scale
  // of their own estimate
  assign rho_base = RATIO_FRAC + {{(SHIFT_W - `FI_EXP_W) {kept_exp[`FI_EXP_W-1]}}, kept_exp} -
      {{(SHIFT_W - `FI_EXP_W) {common_exp[`FI_EXP_W-1]}}, common_exp};

  always @(posedge aclk) begin
    if (start && (state_reg == ST_IDLE)) begin
      span_reg        <= span;
      fft_log2_reg    <= fft_log2;
      scs_reg         <= scs;
      common_exp_reg  <= common_exp;
      slope_reg       <= slope;
      corr2_re_reg    <= corr2_re;
      corr2_im_reg    <= corr2_im;
      corr1s_re_reg   <= corr1s_re;
      corr1s_im_reg   <= corr1s_im;
      cross0_re_reg   <= cross0_re;
      cross0_im_reg   <= cross0_im;
      cross1_re_reg   <= cross1_re;
      cross1_im_reg   <= cross1_im;
      power_reg       <= power;
      count_reg       <= count;
      cross_valid_reg <= cross_valid;
      rho_base_reg    <= rho_base;
      distance_reg    <= distance;
    end
  end

  // The arithmetic below runs freely on registers that the sequencer holds still, and a state
  // that reads a result waits until its pipeline has settled.
  assign settled = (settle_reg == SETTLE);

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

  // vectoring of one 48-bit complex sum: magnitudes, length, shift in two steps
  reg  [   SUM_W-1:0] vec_re_reg;
  reg  [   SUM_W-1:0] vec_im_reg;
  reg                 vec_go_reg;
  reg  [    PREP-1:0] prep_reg;
  reg                 zero_reg;
  reg  [    HALF_W:0] neg_re_low_reg;
  reg  [    HALF_W:0] neg_im_low_reg;
  reg  [   SUM_W-1:0] abs_re_reg;
  reg  [   SUM_W-1:0] abs_im_reg;
  reg  [        23:0] vec_lengths_reg;
  reg  [         5:0] vec_norm_reg;
  reg  [        24:0] coarse_re_reg;
  reg  [        24:0] coarse_im_reg;
  reg  [CORDIC_W-1:0] cordic_x_reg;
  reg  [CORDIC_W-1:0] cordic_y_reg;
  reg  [         5:0] vec_length;
  /* verilator lint_off UNUSEDSIGNAL */  // the cordic input keeps the low bits
  reg  [   SUM_W-1:0] coarse_re;
  reg  [   SUM_W-1:0] coarse_im;
  reg  [        24:0] fine_re;
  reg  [        24:0] fine_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                cordic_start;
  wire                cordic_valid;
  wire [CORDIC_W-1:0] cordic_mag;
  /* verilator lint_off UNUSEDSIGNAL */  // the residual y of vectoring mode is not needed
  wire [CORDIC_W-1:0] cordic_y;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ ANGLE_W-1:0] cordic_angle;

  always @(*) begin
    vec_length = join_lengths(vec_lengths_reg);
    coarse_re  = $signed(vec_re_reg) >>> {vec_norm_reg[5:3], 3'b000};
    coarse_im  = $signed(vec_im_reg) >>> {vec_norm_reg[5:3], 3'b000};
    fine_re    = coarse_re_reg >> vec_norm_reg[2:0];
    fine_im    = coarse_im_reg >> vec_norm_reg[2:0];
  end

  always @(posedge aclk) begin
    if (!run) begin
      prep_reg <= {PREP{1'b0}};
    end else begin
      prep_reg <= {prep_reg[PREP-2:0], vec_go_reg};
    end
  end

  always @(posedge aclk) begin
    if (vec_go_reg) begin
      zero_reg       <= (vec_re_reg == {SUM_W{1'b0}}) && (vec_im_reg == {SUM_W{1'b0}});
      neg_re_low_reg <= {1'b0, ~vec_re_reg[HALF_W-1:0]} + {{HALF_W{1'b0}}, 1'b1};
      neg_im_low_reg <= {1'b0, ~vec_im_reg[HALF_W-1:0]} + {{HALF_W{1'b0}}, 1'b1};
    end
    if (prep_reg[0]) begin
      abs_re_reg <= vec_re_reg[SUM_W-1] ? {
        ~vec_re_reg[SUM_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, neg_re_low_reg[HALF_W]},
        neg_re_low_reg[HALF_W-1:0]
      } : vec_re_reg;
      abs_im_reg <= vec_im_reg[SUM_W-1] ? {
        ~vec_im_reg[SUM_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, neg_im_low_reg[HALF_W]},
        neg_im_low_reg[HALF_W-1:0]
      } : vec_im_reg;
    end
    if (prep_reg[1]) begin
      vec_lengths_reg <= byte_lengths(abs_re_reg | abs_im_reg);
    end
    if (prep_reg[2]) begin
      vec_norm_reg <= (vec_length > 6'd16) ? vec_length - 6'd16 : 6'd0;
    end
    if (prep_reg[3]) begin
      coarse_re_reg <= coarse_re[24:0];
      coarse_im_reg <= coarse_im[24:0];
    end
    if (prep_reg[4]) begin
      cordic_x_reg <= fine_re[CORDIC_W-1:0];
      cordic_y_reg <= fine_im[CORDIC_W-1:0];
    end
  end

  assign cordic_start = prep_reg[PREP-1];

  fi_cordic #(
      .W        (CORDIC_W),
      .ITER     (16),
      .ANGLE_W  (ANGLE_W),
      .VECTORING(1)
  ) u_cordic (
      .aclk     (aclk),
      .aresetn  (run),
      .in_valid (cordic_start),
      .x        (cordic_x_reg),
      .y        (cordic_y_reg),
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
  /* verilator lint_off UNUSEDSIGNAL */  // every root taken here is below 2^24
  wire [31:0] sqrt_root;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // results of the vectorings; the top holds C2 for the spread and X1 for the doppler
  reg [ ANGLE_W-1:0] angle1_reg;
  reg [CORDIC_W-1:0] mag1_reg;
  reg [         5:0] norm1_reg;
  reg [CORDIC_W-1:0] mag1s_reg;
  reg [ ANGLE_W-1:0] angle_x0_reg;
  reg [CORDIC_W-1:0] top_mag_reg;
  reg [         5:0] top_norm_reg;

  // ratio of two vectored magnitudes, |top| 2^shift / |bottom| in Q0.16
  reg [ SHIFT_W-1:0] ratio_shift_reg;
  reg [        63:0] ratio_num;
  reg [        63:0] ratio_den;
  reg                ratio_full;
  reg                ratio_zero;
  reg [CORDIC_W-1:0] bottom_mag;
  reg [         4:0] ratio_right;

  // The divider only takes shifts from -17 to 33, so its inputs stay below 2^51. The bounds
  // hold for any nonzero 18-bit magnitudes.
  // s >= 34 saturates: top >= 1 and bottom < 2^18 give top 2^s / bottom > 2^(s-18) >= 2^16
  // s <= -18 gives zero: top < 2^18 <= bottom 2^-s
  always @(*) begin
    bottom_mag  = (state_reg == ST_RATIO) ? mag1s_reg : mag1_reg;
    ratio_right = 5'd0 - ratio_shift_reg[4:0];
    ratio_full  = $signed(ratio_shift_reg) >= SHIFT_FULL;
    ratio_zero  = $signed(ratio_shift_reg) <= SHIFT_ZERO;
    if (!ratio_shift_reg[SHIFT_W-1]) begin
      ratio_num = {{(64 - CORDIC_W) {1'b0}}, top_mag_reg} << ratio_shift_reg[5:0];
      ratio_den = {{(64 - CORDIC_W) {1'b0}}, bottom_mag};
    end else begin
      ratio_num = {{(64 - CORDIC_W) {1'b0}}, top_mag_reg};
      ratio_den = {{(64 - CORDIC_W) {1'b0}}, bottom_mag} << ratio_right;
    end
  end

  // constant tables
  reg [16:0] recip_reg;
  reg [12:0] delay_scale_reg;
  reg [15:0] cfo_scale_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // every entry is below 2^29
  reg [31:0] doppler_scale_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge aclk) begin
    recip_reg         <= span_recip(span_reg);
    delay_scale_reg   <= delay_scale(span_reg);
    cfo_scale_reg     <= cfo_scale(distance_reg);
    doppler_scale_reg <= doppler_scale(distance_reg, scs_reg);
  end

  // mean delay and slope from the lag-1 angle
  reg [           33:0] residual_prod_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg [           33:0] residual_round_reg;
  reg [`FI_SLOPE_W-1:0] half_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`FI_SLOPE_W-1:0] residual_reg;
  reg [`FI_SLOPE_W-1:0] measured_reg;
  reg [`FI_SLOPE_W-1:0] slope_next_reg;
  reg [`FI_SLOPE_W+4:0] mean_shift_reg;
  reg [           15:0] mean_next_reg;

  always @(posedge aclk) begin
    residual_prod_reg <= $signed(angle1_reg) * $signed({1'b0, recip_reg});
    residual_round_reg <= residual_prod_reg + 34'd2048;
    residual_reg <= -residual_round_reg[12+:`FI_SLOPE_W];
    measured_reg <= slope_reg + residual_reg;
    half_reg <= residual_reg + {{(`FI_SLOPE_W - 1) {1'b0}}, 1'b1};
    slope_next_reg <= slope_reg + {half_reg[`FI_SLOPE_W-1], half_reg[`FI_SLOPE_W-1:1]};
    mean_shift_reg <= $signed(
        {{5{measured_reg[`FI_SLOPE_W-1]}}, measured_reg}
    ) >>> (4'd12 - fft_log2_reg);
    mean_next_reg <= clamp16(
        {{(38 - `FI_SLOPE_W - 5) {mean_shift_reg[`FI_SLOPE_W+4]}}, mean_shift_reg}
    );
  end

  // delay spread from the root; the roots taken here are below 2^24
  reg [36:0] spread_prod_reg;
  reg [37:0] spread_shift_reg;
  reg [15:0] spread_next_reg;
  reg [37:0] spread_round;

  always @(*) begin
    spread_round = {1'b0, spread_prod_reg} + (38'd1 << (5'd23 - {1'b0, fft_log2_reg}));
  end

  always @(posedge aclk) begin
    spread_prod_reg  <= sqrt_root[23:0] * delay_scale_reg;
    spread_shift_reg <= spread_round >> (5'd24 - {1'b0, fft_log2_reg});
    spread_next_reg  <= clamp16(spread_shift_reg);
  end

  // rsrp from the quotient
  reg [23:0] rsrp_lengths_reg;
  reg [ 5:0] rsrp_shift_reg;
  reg [21:0] rsrp_next_reg;
  reg [ 5:0] rsrp_length;
  reg [ 7:0] rsrp_exp;

  always @(*) begin
    rsrp_length = join_lengths(rsrp_lengths_reg);
    rsrp_exp = {common_exp_reg[`FI_EXP_W-1], common_exp_reg[`FI_EXP_W-1], common_exp_reg} +
        {common_exp_reg[`FI_EXP_W-1], common_exp_reg[`FI_EXP_W-1], common_exp_reg} + 8'd4 +
        {2'd0, rsrp_shift_reg};
  end

  always @(posedge aclk) begin
    rsrp_lengths_reg <= byte_lengths({16'd0, div_quot});
    rsrp_shift_reg <= (rsrp_length > 6'd16) ? rsrp_length - 6'd16 : 6'd0;
    rsrp_next_reg <= {
      ($signed(rsrp_exp) > 8'sd31) ? 6'd31 : ($signed(rsrp_exp) < -8'sd32) ? 6'h20 : rsrp_exp[5:0],
      div_quot[rsrp_shift_reg[4:0]+:16]
    };
  end

  // residual cfo from the angle against the previous symbol
  reg [32:0] cfo_prod_reg;
  reg [32:0] cfo_round_reg;
  reg [15:0] cfo_next_reg;

  always @(posedge aclk) begin
    cfo_prod_reg  <= $signed(angle_x0_reg) * $signed({1'b0, cfo_scale_reg});
    cfo_round_reg <= cfo_prod_reg + 33'd32768;
    cfo_next_reg  <= clamp16($signed({{5{cfo_round_reg[32]}}, cfo_round_reg}) >>> 16);
  end

  // doppler, the root times the scale in two parts. The root of a 35-bit value is below 2^18
  // and every scale below 2^29.
  reg  [15:0] ratio_reg;
  reg  [16:0] u_reg;
  reg  [16:0] u_delay_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg  [33:0] u_square_reg;
  reg  [32:0] doppler_upper_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [18:0] v_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the low half carries nothing into the result
  reg  [34:0] doppler_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [31:0] doppler_high_reg;
  reg  [15:0] doppler_next_reg;
  wire [18:0] doppler_root;

  assign doppler_root = {sqrt_root[17:0], 1'b0};

  always @(posedge aclk) begin
    u_reg <= 17'h10000 - {1'b0, ratio_reg};
    u_delay_reg <= u_reg;
    u_square_reg <= u_reg * u_reg;
    v_reg <= {2'b00, u_delay_reg} + {3'd0, u_square_reg[33:18]} + {18'd0, u_square_reg[17]};
    doppler_low_reg <= doppler_root * doppler_scale_reg[15:0];
    doppler_high_reg <= doppler_root * doppler_scale_reg[28:16];
    doppler_upper_reg <= {14'd0, doppler_low_reg[34:16]} + {1'b0, doppler_high_reg} + 33'h8000;
    doppler_next_reg <= doppler_upper_reg[32] ? 16'hffff : doppler_upper_reg[31:16];
  end

  // spread arithmetic of the sequencer
  reg [31:0] square_reg;
  reg [32:0] spread_num;
  reg [34:0] spread_den;
  reg [16:0] first_wide;

  always @(*) begin
    spread_num = {1'b1, 32'd0} - {1'b0, square_reg};
    spread_den = {1'b0, square_reg, 2'b00} - 35'h1_0000_0000;
  end

  // outputs
  reg [`FI_SLOPE_W-1:0] slope_new_reg;
  reg [           15:0] mean_reg;
  reg [           15:0] spread_reg;
  reg [           15:0] first_path_reg;
  reg [           21:0] rsrp_reg;
  reg                   cfo_valid_reg;
  reg [           15:0] cfo_reg;
  reg [           15:0] doppler_reg;
  reg                   done_reg;
  reg                   slope_valid_reg;

  always @(*) begin
    first_wide = {mean_reg[15], mean_reg} - {spread_reg[15], spread_reg};
  end

  always @(posedge aclk) begin
    if (!run) begin
      state_reg       <= ST_IDLE;
      settle_reg      <= 3'd0;
      vec_go_reg      <= 1'b0;
      div_start_reg   <= 1'b0;
      sqrt_start_reg  <= 1'b0;
      done_reg        <= 1'b0;
      slope_valid_reg <= 1'b0;
      cfo_valid_reg   <= 1'b0;
    end else begin
      vec_go_reg      <= 1'b0;
      div_start_reg   <= 1'b0;
      sqrt_start_reg  <= 1'b0;
      done_reg        <= 1'b0;
      slope_valid_reg <= 1'b0;
      if (!settled) begin
        settle_reg <= settle_reg + 3'd1;
      end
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
          vec_go_reg <= 1'b1;
          state_reg  <= ST_C1_WAIT;
        end
        ST_C1_WAIT: begin
          if (cordic_valid) begin
            angle1_reg <= zero_reg ? {ANGLE_W{1'b0}} : cordic_angle;
            mag1_reg   <= zero_reg ? {CORDIC_W{1'b0}} : cordic_mag;
            norm1_reg  <= vec_norm_reg;
            vec_re_reg <= corr2_re_reg;
            vec_im_reg <= corr2_im_reg;
            settle_reg <= 3'd0;
            state_reg  <= ST_SLOPE;
          end
        end
        // the next item waits for this slope, so it is taken before the lag-2 vectoring
        ST_SLOPE: begin
          if (settled) begin
            slope_new_reg   <= slope_next_reg;
            mean_reg        <= mean_next_reg;
            slope_valid_reg <= 1'b1;
            state_reg       <= ST_C2;
          end
        end
        ST_C2: begin
          vec_go_reg <= 1'b1;
          state_reg  <= ST_C2_WAIT;
        end
        ST_C2_WAIT: begin
          if (cordic_valid) begin
            top_mag_reg  <= zero_reg ? {CORDIC_W{1'b0}} : cordic_mag;
            top_norm_reg <= vec_norm_reg;
            vec_re_reg   <= corr1s_re_reg;
            vec_im_reg   <= corr1s_im_reg;
            state_reg    <= ST_C1S;
          end
        end
        ST_C1S: begin
          vec_go_reg <= 1'b1;
          state_reg  <= ST_C1S_WAIT;
        end
        ST_C1S_WAIT: begin
          if (cordic_valid) begin
            mag1s_reg       <= zero_reg ? {CORDIC_W{1'b0}} : cordic_mag;
            ratio_shift_reg <= RATIO_FRAC + {2'b00, top_norm_reg} - {2'b00, vec_norm_reg};
            state_reg       <= ST_RATIO;
          end
        end
        ST_RATIO: begin
          if ((mag1s_reg == {CORDIC_W{1'b0}}) || (top_mag_reg == {CORDIC_W{1'b0}})) begin
            spread_reg <= 16'd0;
            state_reg  <= ST_RSRP;
          end else if (ratio_full || ratio_zero) begin
            ratio_reg <= {16{ratio_full}};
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
            settle_reg <= 3'd0;
            state_reg  <= ST_SPREAD_OUT;
          end
        end
        ST_SPREAD_OUT: begin
          if (settled) begin
            spread_reg <= spread_next_reg;
            state_reg  <= ST_RSRP;
          end
        end
        ST_RSRP: begin
          first_path_reg <= clamp16({{21{first_wide[16]}}, first_wide});
          div_num_reg    <= {16'd0, power_reg};
          div_den_reg    <= {50'd0, count_reg, 2'b00};
          div_start_reg  <= 1'b1;
          state_reg      <= ST_RSRP_WAIT;
        end
        ST_RSRP_WAIT: begin
          if (div_done) begin
            settle_reg <= 3'd0;
            state_reg  <= ST_RSRP_OUT;
          end
        end
        ST_RSRP_OUT: begin
          if (settled) begin
            rsrp_reg   <= (count_reg == 12'd0) ? 22'd0 : rsrp_next_reg;
            vec_re_reg <= cross0_re_reg;
            vec_im_reg <= cross0_im_reg;
            state_reg  <= cross_valid_reg ? ST_X0 : ST_DONE;
          end
        end
        ST_X0: begin
          vec_go_reg <= 1'b1;
          state_reg  <= ST_X0_WAIT;
        end
        ST_X0_WAIT: begin
          if (cordic_valid) begin
            angle_x0_reg <= zero_reg ? {ANGLE_W{1'b0}} : cordic_angle;
            vec_re_reg   <= cross1_re_reg;
            vec_im_reg   <= cross1_im_reg;
            state_reg    <= ST_X1;
          end
        end
        ST_X1: begin
          vec_go_reg <= 1'b1;
          state_reg  <= ST_X1_WAIT;
        end
        ST_X1_WAIT: begin
          if (cordic_valid) begin
            top_mag_reg     <= zero_reg ? {CORDIC_W{1'b0}} : cordic_mag;
            ratio_shift_reg <= rho_base_reg + {2'b00, vec_norm_reg} - {2'b00, norm1_reg};
            cfo_valid_reg   <= 1'b1;
            cfo_reg         <= cfo_next_reg;
            state_reg       <= ST_RHO;
          end
        end
        ST_RHO: begin
          if ((mag1_reg == {CORDIC_W{1'b0}}) || (top_mag_reg == {CORDIC_W{1'b0}})) begin
            state_reg <= ST_DONE;
          end else if (ratio_full || ratio_zero) begin
            ratio_reg  <= {16{ratio_full}};
            settle_reg <= 3'd0;
            state_reg  <= ST_TIME_ROOT;
          end else begin
            div_num_reg   <= ratio_num;
            div_den_reg   <= ratio_den;
            div_start_reg <= 1'b1;
            state_reg     <= ST_RHO_WAIT;
          end
        end
        ST_RHO_WAIT: begin
          if (div_done) begin
            ratio_reg  <= (div_quot > 32'd65535) ? 16'hffff : div_quot[15:0];
            settle_reg <= 3'd0;
            state_reg  <= ST_TIME_ROOT;
          end
        end
        ST_TIME_ROOT: begin
          if (settled) begin
            sqrt_value_reg <= {29'd0, v_reg, 16'd0};
            sqrt_start_reg <= 1'b1;
            state_reg      <= ST_TIME_WAIT;
          end
        end
        ST_TIME_WAIT: begin
          if (sqrt_done) begin
            settle_reg <= 3'd0;
            state_reg  <= ST_DOPPLER_OUT;
          end
        end
        ST_DOPPLER_OUT: begin
          if (settled) begin
            doppler_reg <= doppler_next_reg;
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

  assign done        = done_reg;
  assign slope_valid = slope_valid_reg;
  assign slope_new   = slope_new_reg;
  assign mean_delay  = mean_reg;
  assign spread      = spread_reg;
  assign first_path  = first_path_reg;
  assign rsrp        = rsrp_reg;
  assign cfo_valid   = cfo_valid_reg;
  assign cfo         = cfo_reg;
  assign doppler     = doppler_reg;

endmodule
