`include "fi_defs.vh"

module fi_tinterp (
    input  wire                            aclk,
    input  wire                            aresetn,
    input  wire                            flush,
    input  wire                            coef_valid,
    input  wire [     `FI_COEF_ADDR_W-1:0] coef_addr,
    /* verilator lint_off UNUSEDSIGNAL */  // weights are 16 bits
    input  wire [     `FI_COEF_DATA_W-1:0] coef_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                            row_valid,
    input  wire                            row_ready,
    input  wire [         `FI_ENTRY_W-1:0] row_entry,
    input  wire [            `FI_SC_W-1:0] row_sc,
    input  wire [`FI_NLINK*`FI_CPLX_W-1:0] row_h,
    input  wire [`FI_NLAYER*`FI_EXP_W-1:0] row_exp,
    input  wire                            cov_valid,
    input  wire [         `FI_ENTRY_W-1:0] cov_entry,
    input  wire [                     7:0] cov_bundle,
    input  wire [       `FI_COV_REC_W-1:0] cov_rec,
    input  wire                            ti_set_valid,
    output wire                            ti_set_ready,
    input  wire [         `FI_TISET_W-1:0] ti_set,
    input  wire                            ti_rd_valid,
    output wire                            ti_rd_ready,
    input  wire [            `FI_SC_W-1:0] ti_rd_sc,
    output wire                            ti_rsp_valid,
    output wire [`FI_NLINK*`FI_CPLX_W-1:0] ti_rsp_h,
    output wire [`FI_NLAYER*`FI_EXP_W-1:0] ti_rsp_exp,
    output wire [       `FI_COV_REC_W-1:0] ti_rsp_cov,
    output wire                            ti_rsp_bstart
);

  `include "fi_tinterp_tbl.vh"

  localparam NENTRY = `FI_NENTRY;
  localparam NPOS = 4;
  localparam NLAYER = `FI_NLAYER;
  localparam NANT = `FI_NANT;
  localparam ROW_W = `FI_NLINK * `FI_CPLX_W;
  localparam COV_W = `FI_COV_REC_W;
  localparam NFIELD = 16;
  localparam EXPS_W = NLAYER * `FI_EXP_W;
  localparam LATENCY = 6;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WEIGHT = 3'd1;
  localparam [2:0] ST_ROUND = 3'd2;
  localparam [2:0] ST_ALIGN = 3'd3;
  localparam [2:0] ST_READY = 3'd4;

  wire run;

  assign run = aresetn && !flush;

  // wiener weights
  reg [128*16-1:0] wiener_reg;

  always @(posedge aclk) begin
    if (!aresetn) begin
      wiener_reg <= {128 * 16{1'b0}};
    end else if (coef_valid && coef_addr[11] && (coef_addr[10:7] == 4'd0)) begin
      wiener_reg[16*coef_addr[6:0]+:16] <= coef_data[15:0];
    end
  end

  // entry exponents
  reg  [NENTRY*EXPS_W-1:0] entry_exp_reg;
  wire                     row_fire;

  assign row_fire = row_valid && row_ready;

  always @(posedge aclk) begin
    if (row_fire) begin
      entry_exp_reg[EXPS_W*row_entry+:EXPS_W] <= row_exp;
    end
  end

  // read setup
  reg  [              2:0] state_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the weights already follow the list, and the prb count is not needed
  reg  [  `FI_TISET_W-1:0] set_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      NPOS*16-1:0] weight_reg;
  reg  [             21:0] product_reg;
  reg                      low_reg;
  reg  [NPOS*NLAYER*5-1:0] shift_reg;
  reg  [       EXPS_W-1:0] out_exp_reg;
  reg  [       NPOS*5-1:0] cov_shift_reg;
  reg  [              5:0] cov_exp_reg;
  reg  [             14:0] cov_recip_reg;

  wire [    `FI_SYM_W-1:0] set_symbol;
  wire [              2:0] set_count;
  wire [       NPOS*3-1:0] set_entries;
  /* verilator lint_off UNUSEDSIGNAL */  // linear weights use the first two entries
  wire [       NPOS*4-1:0] set_symbols;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [              1:0] set_mode;
  wire                     set_wset;
  wire [              8:0] set_prb_start;
  wire [              2:0] set_bundle;

  assign set_symbol    = set_reg[`FI_TISET_SYM_LSB+:`FI_SYM_W];
  assign set_count     = set_reg[`FI_TISET_NENT_LSB+:3];
  assign set_entries   = set_reg[`FI_TISET_ENT_LSB+:NPOS*3];
  assign set_symbols   = set_reg[`FI_TISET_ENTSYM_LSB+:NPOS*4];
  assign set_mode      = set_reg[`FI_TISET_TMODE_LSB+:2];
  assign set_wset      = set_reg[`FI_TISET_TSET_LSB];
  assign set_prb_start = set_reg[`FI_TISET_PRB_LSB+`FI_D_PRBSTART_LSB+:9];
  assign set_bundle    = set_reg[`FI_TISET_PRB_LSB+`FI_D_BUNDLE_LSB+:3];

  // in-flight reads
  reg  [LATENCY-1:0] valid_reg;
  wire               pipe_empty;

  assign pipe_empty = (valid_reg == {LATENCY{1'b0}});

  assign ti_set_ready = run && ((state_reg == ST_IDLE) || ((state_reg == ST_READY) && pipe_empty &&
                                                          !ti_rd_valid));

  // linear weights
  reg     [ 3:0] sym_low;
  reg     [ 3:0] sym_high;
  reg     [ 4:0] offset;
  reg     [16:0] recip;
  reg     [21:0] product_value;
  /* verilator lint_off UNUSEDSIGNAL */  // rounded away
  reg     [21:0] product_round;
  /* verilator lint_on UNUSEDSIGNAL */
  integer        p;
  integer        p_1;
  integer        p_2;
  integer        p_3;
  integer        p_4;
  integer        p_5;
  integer        p_6;
  integer        p_7;
  integer        f_1;
  integer        f_2;
  integer        v_1;
  integer        v_2;
  integer        l;
  integer        f;

  always @(*) begin
    if (set_symbols[3:0] <= set_symbols[7:4]) begin
      sym_low  = set_symbols[3:0];
      sym_high = set_symbols[7:4];
    end else begin
      sym_low  = set_symbols[7:4];
      sym_high = set_symbols[3:0];
    end
    offset        = {1'b0, set_symbol} - {1'b0, sym_low};
    recip         = tinterp_recip(sym_high - sym_low);
    product_value = $signed(offset) * $signed({1'b0, recip});
    product_round = product_reg + 22'd32;
  end

  // exponent alignment over the weighted entries
  reg [    `FI_EXP_W-1:0] top_exp;
  reg [    `FI_EXP_W-1:0] entry_value;
  reg [              6:0] exp_gap;
  reg [NPOS*NLAYER*5-1:0] shift_next;
  reg [       EXPS_W-1:0] top_next;
  reg [              5:0] cov_top;
  reg [              5:0] cov_value;
  reg [       NPOS*5-1:0] cov_shift_next;
  reg [              2:0] weighted;
  reg [              2:0] entry_id;

  // covariance of the current and the next bundle, per list position
  reg [   NPOS*COV_W-1:0] cur_cov_reg;
  reg [   NPOS*COV_W-1:0] next_cov_reg;

  always @(*) begin
    for (l = 0; l < NLAYER; l = l + 1) begin
      top_exp = 6'h20;
      for (p = 0; p < NPOS; p = p + 1) begin
        entry_id    = set_entries[3*p+:3];
        entry_value = entry_exp_reg[EXPS_W*entry_id+`FI_EXP_W*l+:`FI_EXP_W];
        if ((weight_reg[16*p+:16] != 16'd0) && ($signed(entry_value) > $signed(top_exp))) begin
          top_exp = entry_value;
        end
      end
      if (weight_reg == {NPOS * 16{1'b0}}) begin
        top_exp = 6'd0;
      end
      top_next[`FI_EXP_W*l+:`FI_EXP_W] = top_exp;
      for (p = 0; p < NPOS; p = p + 1) begin
        entry_id                      = set_entries[3*p+:3];
        entry_value                   = entry_exp_reg[EXPS_W*entry_id+`FI_EXP_W*l+:`FI_EXP_W];
        exp_gap                       = {top_exp[5], top_exp} - {entry_value[5], entry_value};
        shift_next[5*(NLAYER*p+l)+:5] = (exp_gap > 7'd31) ? 5'd31 : exp_gap[4:0];
      end
    end

    cov_top  = 6'h20;
    weighted = 3'd0;
    for (p = 0; p < NPOS; p = p + 1) begin
      cov_value = cur_cov_reg[COV_W*p+256+:6];
      if (weight_reg[16*p+:16] != 16'd0) begin
        weighted = weighted + 3'd1;
        if ($signed(cov_value) > $signed(cov_top)) begin
          cov_top = cov_value;
        end
      end
    end
    if (weighted == 3'd0) begin
      cov_top = 6'd0;
    end
    for (p = 0; p < NPOS; p = p + 1) begin
      cov_value = cur_cov_reg[COV_W*p+256+:6];
      exp_gap = {cov_top[5], cov_top} - {cov_value[5], cov_value};
      cov_shift_next[5*p+:5] = (exp_gap > 7'd31) ? 5'd31 : exp_gap[4:0];
    end
  end

  // bundle tracking
  reg  [`FI_SC_W:0] next_edge_reg;
  reg  [`FI_SC_W:0] bundle_sc;
  reg  [       7:0] bundle_reg;
  reg               first_reg;
  wire              rd_fire;
  wire              advance;
  wire [`FI_SC_W:0] first_edge;

  assign bundle_sc = {1'b0, 12'd12} << set_bundle;
  assign first_edge = (set_bundle == 3'd0) ? {1'b1, {`FI_SC_W{1'b0}}} :
      (({4'd0, set_prb_start >> set_bundle} + 13'd1) << set_bundle) * 13'd12;
  assign ti_rd_ready = run && (state_reg == ST_READY);
  assign rd_fire = ti_rd_valid && ti_rd_ready;
  assign advance = rd_fire && !first_reg && ({1'b0, ti_rd_sc} >= next_edge_reg);

  // estimate banks: each bank registers its request and does it one cycle
  // later, so read data arrive two cycles after the request
  wire [NENTRY*ROW_W-1:0] bank_rdata;
  wire [NENTRY*COV_W-1:0] cov_rdata;
  reg  [      NENTRY-1:0] bank_read;
  reg  [      NENTRY-1:0] cov_read;
  reg  [             7:0] cov_addr;

  always @(*) begin
    bank_read = {NENTRY{1'b0}};
    cov_read  = {NENTRY{1'b0}};
    for (p_1 = 0; p_1 < NPOS; p_1 = p_1 + 1) begin
      if (rd_fire && (p_1 < set_count)) begin
        bank_read[set_entries[3*p_1+:3]] = 1'b1;
      end
      if (((state_reg == ST_WEIGHT) || (state_reg == ST_ROUND) || advance) && (p_1 < set_count)) begin
        cov_read[set_entries[3*p_1+:3]] = 1'b1;
      end
    end
    if (state_reg == ST_WEIGHT) begin
      cov_addr = 8'd0;
    end else if (state_reg == ST_ROUND) begin
      cov_addr = 8'd1;
    end else begin
      cov_addr = bundle_reg + 8'd2;
    end
  end

  genvar e;
  generate
    for (e = 0; e < NENTRY; e = e + 1) begin : g_entry
      wire write_row;
      wire write_cov;

      assign write_row = row_fire && (row_entry == e);
      assign write_cov = cov_valid && (cov_entry == e);

      fi_tinterp_bank #(
          .WIDTH (ROW_W),
          .DEPTH (`FI_NSC_MAX),
          .ADDR_W(`FI_SC_W)
      ) u_rows (
          .aclk   (aclk),
          .aresetn(aresetn),
          .en     (write_row || bank_read[e]),
          .we     (write_row),
          .addr   (write_row ? row_sc : ti_rd_sc),
          .wdata  (row_h),
          .rdata  (bank_rdata[ROW_W*e+:ROW_W])
      );

      fi_tinterp_bank #(
          .WIDTH (COV_W),
          .DEPTH (256),
          .ADDR_W(8)
      ) u_cov (
          .aclk   (aclk),
          .aresetn(aresetn),
          .en     (write_cov || cov_read[e]),
          .we     (write_cov),
          .addr   (write_cov ? cov_bundle : cov_addr),
          .wdata  (cov_rec),
          .rdata  (cov_rdata[COV_W*e+:COV_W])
      );
    end
  endgenerate

  // covariance words by list position, two cycles after their read
  reg [NPOS*COV_W-1:0] cov_by_pos;
  reg                  cov_load_next_reg;
  reg                  cov_load_reg;

  always @(*) begin
    for (p_2 = 0; p_2 < NPOS; p_2 = p_2 + 1) begin
      cov_by_pos[COV_W*p_2+:COV_W] = cov_rdata[COV_W*set_entries[3*p_2+:3]+:COV_W];
    end
  end

  // setup sequence and bundle state
  always @(posedge aclk) begin
    if (!run) begin
      state_reg         <= ST_IDLE;
      first_reg         <= 1'b0;
      bundle_reg        <= 8'd0;
      next_edge_reg     <= {(`FI_SC_W + 1) {1'b0}};
      cov_load_next_reg <= 1'b0;
      cov_load_reg      <= 1'b0;
    end else begin
      // current and next covariance run one cycle behind the reads, as the
      // rows do: the word read in ST_WEIGHT becomes current after ST_ALIGN,
      // the word read in ST_ROUND or at a bundle edge becomes next two cycles
      // after its read, and next becomes current one cycle after the edge
      cov_load_next_reg <= advance;
      cov_load_reg      <= cov_load_next_reg || (state_reg == ST_ALIGN);
      if (cov_load_reg) begin
        next_cov_reg <= cov_by_pos;
      end
      if (state_reg == ST_ALIGN) begin
        cur_cov_reg <= cov_by_pos;
      end
      if (cov_load_next_reg) begin
        cur_cov_reg <= next_cov_reg;
      end
      case (state_reg)
        ST_WEIGHT: begin
          product_reg <= product_value;
          low_reg     <= (set_symbols[3:0] > set_symbols[7:4]);
          state_reg   <= ST_ROUND;
        end
        ST_ROUND: begin
          case (set_mode)
            `FI_TIME_HOLD: weight_reg <= {48'd0, 16'd1024};
            `FI_TIME_LINEAR: begin
              if (set_count == 3'd1) begin
                weight_reg <= {48'd0, 16'd1024};
              end else if (low_reg) begin
                weight_reg <= {32'd0, 16'd1024 - product_round[21:6], product_round[21:6]};
              end else begin
                weight_reg <= {32'd0, product_round[21:6], 16'd1024 - product_round[21:6]};
              end
            end
            default: begin
              for (p_3 = 0; p_3 < NPOS; p_3 = p_3 + 1) begin
                if (p_3 < set_count) begin
                  weight_reg[16*p_3+:16] <= wiener_reg[16*(64*set_wset+4*set_symbol+p_3)+:16];
                end else begin
                  weight_reg[16*p_3+:16] <= 16'd0;
                end
              end
            end
          endcase
          state_reg <= ST_ALIGN;
        end
        ST_ALIGN: begin
          shift_reg     <= shift_next;
          out_exp_reg   <= top_next;
          first_reg     <= 1'b1;
          bundle_reg    <= 8'd0;
          next_edge_reg <= first_edge;
          state_reg     <= ST_READY;
        end
        ST_READY: begin
          if (ti_set_valid && ti_set_ready) begin
            state_reg <= ST_WEIGHT;
          end
        end
        default: begin
          if (ti_set_valid && ti_set_ready) begin
            state_reg <= ST_WEIGHT;
          end
        end
      endcase

      if (rd_fire) begin
        first_reg <= 1'b0;
      end
      if (advance) begin
        bundle_reg    <= bundle_reg + 8'd1;
        next_edge_reg <= next_edge_reg + bundle_sc;
      end
    end
  end

  always @(posedge aclk) begin
    if (ti_set_valid && ti_set_ready) begin
      set_reg <= ti_set;
    end
  end

  // covariance alignment follows the current bundle; the records are delayed
  // with their shifts so that reads of the previous bundle still see its own
  reg [NPOS*COV_W-1:0] cov_cur_d_reg;

  always @(posedge aclk) begin
    cov_cur_d_reg <= cur_cov_reg;
    cov_shift_reg <= cov_shift_next;
    cov_exp_reg   <= cov_top;
    case (weighted)
      3'd1: cov_recip_reg <= 15'd16384;
      3'd2: cov_recip_reg <= 15'd8192;
      3'd3: cov_recip_reg <= 15'd5461;
      default: cov_recip_reg <= 15'd4096;
    endcase
  end

  // read pipeline: r0 bank request, rb bank read, r1 select, r2 weight,
  // r3 align and pair, r4 sum
  reg [NPOS*ROW_W-1:0] r1_data_reg;
  reg                  r1_bstart_reg;
  reg [NPOS*ROW_W-1:0] r1_next;

  reg                  r0_bstart_reg;
  reg                  rb_bstart_reg;

  always @(*) begin
    for (p_4 = 0; p_4 < NPOS; p_4 = p_4 + 1) begin
      r1_next[ROW_W*p_4+:ROW_W] = bank_rdata[ROW_W*set_entries[3*p_4+:3]+:ROW_W];
    end
  end

  always @(posedge aclk) begin
    r0_bstart_reg <= first_reg || advance;
    rb_bstart_reg <= r0_bstart_reg;
    r1_data_reg   <= r1_next;
    r1_bstart_reg <= rb_bstart_reg;
  end

  reg     [NPOS*`FI_NLINK*2*32-1:0] r2_prod_reg;
  reg                               r2_bstart_reg;
  reg     [NPOS*`FI_NLINK*2*32-1:0] prod_next;
  integer                           v;

  always @(*) begin
    for (p_5 = 0; p_5 < NPOS; p_5 = p_5 + 1) begin
      for (v = 0; v < 2 * `FI_NLINK; v = v + 1) begin
        prod_next[32*(2*`FI_NLINK*p_5+v)+:32] = $signed(r1_data_reg[ROW_W*p_5+16*v+:16]) *
            $signed(weight_reg[16*p_5+:16]);
      end
    end
  end

  always @(posedge aclk) begin
    r2_prod_reg   <= prod_next;
    r2_bstart_reg <= r1_bstart_reg;
  end

  reg [2*2*`FI_NLINK*33-1:0] r3_pair_reg;
  reg                        r3_bstart_reg;
  reg [2*2*`FI_NLINK*33-1:0] pair_next;
  reg [                31:0] shifted0;
  reg [                31:0] shifted1;

  always @(*) begin
    for (p_6 = 0; p_6 < 2; p_6 = p_6 + 1) begin
      for (v_1 = 0; v_1 < 2 * `FI_NLINK; v_1 = v_1 + 1) begin
        shifted0 = $signed(r2_prod_reg[32*(2*`FI_NLINK*(2*p_6)+v_1)+:32]) >>>
            shift_reg[5*(NLAYER*(2*p_6)+v_1/(2*NANT))+:5];
        shifted1 = $signed(r2_prod_reg[32*(2*`FI_NLINK*(2*p_6+1)+v_1)+:32]) >>>
            shift_reg[5*(NLAYER*(2*p_6+1)+v_1/(2*NANT))+:5];
        pair_next[33*(2*`FI_NLINK*p_6+v_1)+:33] = {shifted0[31], shifted0} + {shifted1[31], shifted1};
      end
    end
  end

  always @(posedge aclk) begin
    r3_pair_reg   <= pair_next;
    r3_bstart_reg <= r2_bstart_reg;
  end

  reg [ROW_W-1:0] r4_h_reg;
  reg             r4_bstart_reg;
  reg [ROW_W-1:0] h_next;
  reg [     33:0] sum;
  reg [     33:0] rounded;

  always @(*) begin
    for (v_2 = 0; v_2 < 2 * `FI_NLINK; v_2 = v_2 + 1) begin
      sum = {r3_pair_reg[33*v_2+32], r3_pair_reg[33*v_2+:33]} +
          {r3_pair_reg[33*(2*`FI_NLINK+v_2)+32], r3_pair_reg[33*(2*`FI_NLINK+v_2)+:33]};
      rounded = $signed(sum + 34'd512) >>> 10;
      if (rounded[33:15] == {19{rounded[15]}}) begin
        h_next[16*v_2+:16] = rounded[15:0];
      end else begin
        h_next[16*v_2+:16] = rounded[33] ? 16'h8000 : 16'h7fff;
      end
    end
  end

  always @(posedge aclk) begin
    r4_h_reg      <= h_next;
    r4_bstart_reg <= r3_bstart_reg;
  end

  // covariance mean: c1 align, c2 sum, c3 scale
  reg [NPOS*17*16-1:0] c1_field_reg;
  reg [   NPOS*17-1:0] c1_noise_reg;
  reg [NPOS*17*16-1:0] c1_next;
  reg [   NPOS*17-1:0] c1_noise_next;
  reg [          16:0] aligned;

  always @(*) begin
    for (p_7 = 0; p_7 < NPOS; p_7 = p_7 + 1) begin
      for (f = 0; f < NFIELD; f = f + 1) begin
        aligned = $signed({cov_cur_d_reg[COV_W*p_7+16*f+15], cov_cur_d_reg[COV_W*p_7+16*f+:16]}) >>>
            cov_shift_reg[5*p_7+:5];
        if (weight_reg[16*p_7+:16] == 16'd0) begin
          aligned = 17'd0;
        end
        c1_next[17*(NFIELD*p_7+f)+:17] = aligned;
      end
      aligned = {1'b0, cov_cur_d_reg[COV_W*p_7+262+:16]} >> cov_shift_reg[5*p_7+:5];
      if (weight_reg[16*p_7+:16] == 16'd0) begin
        aligned = 17'd0;
      end
      c1_noise_next[17*p_7+:17] = aligned;
    end
  end

  reg [14:0] c1_recip_reg;
  reg [ 5:0] c1_exp_reg;

  always @(posedge aclk) begin
    c1_field_reg <= c1_next;
    c1_noise_reg <= c1_noise_next;
    c1_recip_reg <= cov_recip_reg;
    c1_exp_reg   <= cov_exp_reg;
  end

  reg [NFIELD*19-1:0] c2_sum_reg;
  reg [         18:0] c2_noise_reg;
  reg [         14:0] c2_recip_reg;
  reg [          5:0] c2_exp_reg;
  reg [NFIELD*19-1:0] c2_next;
  reg [         18:0] c2_noise_next;

  always @(*) begin
    for (f_1 = 0; f_1 < NFIELD; f_1 = f_1 + 1) begin
      c2_next[19*f_1+:19] = {{2{c1_field_reg[17*f_1+16]}}, c1_field_reg[17*f_1+:17]} +
          {{2{c1_field_reg[17*(NFIELD+f_1)+16]}}, c1_field_reg[17*(NFIELD+f_1)+:17]} +
          {{2{c1_field_reg[17*(2*NFIELD+f_1)+16]}}, c1_field_reg[17*(2*NFIELD+f_1)+:17]} +
          {{2{c1_field_reg[17*(3*NFIELD+f_1)+16]}}, c1_field_reg[17*(3*NFIELD+f_1)+:17]};
    end
    c2_noise_next = {2'd0, c1_noise_reg[0+:17]} + {2'd0, c1_noise_reg[17+:17]} +
        {2'd0, c1_noise_reg[34+:17]} + {2'd0, c1_noise_reg[51+:17]};
  end

  always @(posedge aclk) begin
    c2_sum_reg   <= c2_next;
    c2_noise_reg <= c2_noise_next;
    c2_recip_reg <= c1_recip_reg;
    c2_exp_reg   <= c1_exp_reg;
  end

  reg [COV_W-1:0] c3_cov_reg;
  reg [COV_W-1:0] c3_next;
  reg [     34:0] scaled;

  always @(*) begin
    for (f_2 = 0; f_2 < NFIELD; f_2 = f_2 + 1) begin
      scaled = $signed(c2_sum_reg[19*f_2+:19]) * $signed({1'b0, c2_recip_reg});
      scaled = $signed(scaled + 35'd8192) >>> 14;
      if (scaled[34:15] == {20{scaled[15]}}) begin
        c3_next[16*f_2+:16] = scaled[15:0];
      end else begin
        c3_next[16*f_2+:16] = scaled[34] ? 16'h8000 : 16'h7fff;
      end
    end
    c3_next[256+:6] = c2_exp_reg;
    scaled = {16'd0, c2_noise_reg} * {20'd0, c2_recip_reg};
    scaled = (scaled + 35'd8192) >> 14;
    c3_next[262+:16] = (scaled[34:16] != 19'd0) ? 16'hffff : scaled[15:0];
  end

  always @(posedge aclk) begin
    c3_cov_reg <= c3_next;
  end

  // valid along r0, rb, r1 .. r4
  always @(posedge aclk) begin
    if (!run) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], rd_fire};
    end
  end

  assign ti_rsp_valid  = run && valid_reg[LATENCY-1];
  assign ti_rsp_h      = r4_h_reg;
  assign ti_rsp_exp    = out_exp_reg;
  assign ti_rsp_cov    = c3_cov_reg;
  assign ti_rsp_bstart = r4_bstart_reg;

endmodule
