`include "fi_defs.vh"

module fi_search_norm (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 in_valid,
    input  wire [         83:0] in_num,
    input  wire [         11:0] in_hyp,
    input  wire [         25:0] in_energy,
    input  wire                 in_mark,
    input  wire [`FI_IDX_W-1:0] in_tag,
    output wire                 out_valid,
    output wire                 out_mark,
    output wire [`FI_IDX_W-1:0] out_tag,
    output wire [         15:0] out_metric,
    output wire [          1:0] out_nid2,
    output wire [          3:0] out_hyp
);

  localparam NID2 = 3;
  localparam NUM_W = 28;
  localparam ENERGY_W = 26;
  localparam DEN_W = 36;
  localparam METRIC_W = 16;
  localparam [4:0] LAST_BIT = 5'd15;

  `include "fi_search_norm_tbl.vh"

  // metric = floor(2^24 num / (energy * W_u)) for every N_ID2, one quotient
  // bit a cycle in three dividers side by side
  localparam [2:0] DIV_IDLE = 3'd0;
  localparam [2:0] DIV_SCALE = 3'd1;
  localparam [2:0] DIV_CHECK = 3'd2;
  localparam [2:0] DIV_RUN = 3'd3;
  localparam [2:0] DIV_PICK = 3'd4;

  reg  [              2:0] state_reg;
  reg  [              4:0] bit_reg;
  reg  [     ENERGY_W-1:0] energy_reg;
  reg  [   NID2*NUM_W-1:0] num_reg;
  reg  [             11:0] hyp_reg;
  reg                      mark_reg;
  reg  [    `FI_IDX_W-1:0] tag_reg;
  reg                      out_valid_reg;
  reg  [     METRIC_W-1:0] out_metric_reg;
  reg  [              1:0] out_nid2_reg;
  reg  [              3:0] out_hyp_reg;

  wire [NID2*METRIC_W-1:0] quot;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      state_reg     <= DIV_IDLE;
      bit_reg       <= 5'd0;
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= 1'b0;
      case (state_reg)
        DIV_IDLE: begin
          if (in_valid) begin
            state_reg <= DIV_SCALE;
          end
        end
        DIV_SCALE: begin
          state_reg <= DIV_CHECK;
        end
        DIV_CHECK: begin
          bit_reg   <= 5'd0;
          state_reg <= DIV_RUN;
        end
        DIV_RUN: begin
          bit_reg <= bit_reg + 1'b1;
          if (bit_reg == LAST_BIT) begin
            state_reg <= DIV_PICK;
          end
        end
        default: begin
          out_valid_reg <= 1'b1;
          state_reg     <= DIV_IDLE;
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    if ((state_reg == DIV_IDLE) && in_valid) begin
      energy_reg <= in_energy;
      num_reg    <= in_num;
      hyp_reg    <= in_hyp;
      mark_reg   <= in_mark;
      tag_reg    <= in_tag;
    end
  end

  genvar u;
  generate
    for (u = 0; u < NID2; u = u + 1) begin : g_div
      localparam [9:0] WEIGHT = (u == 0) ? SRCH_EQ_REF0 : (u == 1) ? SRCH_EQ_REF1 : SRCH_EQ_REF2;

      reg  [   DEN_W-1:0] den_reg;
      reg  [   DEN_W-1:0] rem_reg;
      reg  [METRIC_W-1:0] quot_reg;
      wire [     DEN_W:0] rem_twice;
      wire                take;
      wire [   DEN_W-1:0] dividend;

      assign dividend  = {num_reg[u*NUM_W+:NUM_W], 8'd0};
      assign rem_twice = {rem_reg, 1'b0};
      assign take      = rem_twice >= {1'b0, den_reg};

      always @(posedge aclk) begin
        case (state_reg)
          DIV_SCALE: begin
            den_reg <= energy_reg * WEIGHT;
          end
          DIV_CHECK: begin
            rem_reg <= dividend;
            if (energy_reg == {ENERGY_W{1'b0}}) begin
              quot_reg <= {METRIC_W{1'b0}};
            end else if (dividend >= den_reg) begin
              quot_reg <= {METRIC_W{1'b1}};
            end else begin
              quot_reg <= {METRIC_W{1'b0}};
            end
          end
          DIV_RUN: begin
            if ((energy_reg != {ENERGY_W{1'b0}}) && (dividend < den_reg)) begin
              rem_reg  <= take ? rem_twice[DEN_W-1:0] - den_reg : rem_twice[DEN_W-1:0];
              quot_reg <= {quot_reg[METRIC_W-2:0], take};
            end
          end
          default: begin
          end
        endcase
      end

      assign quot[u*METRIC_W+:METRIC_W] = quot_reg;
    end
  endgenerate

  // largest metric, the lowest N_ID2 on ties
  wire [METRIC_W-1:0] metric0;
  wire [METRIC_W-1:0] metric1;
  wire [METRIC_W-1:0] metric2;
  wire                one_wins;
  wire [METRIC_W-1:0] lead_metric;
  wire [         1:0] lead_nid2;
  wire                two_wins;
  wire [         1:0] win_nid2;

  assign metric0     = quot[0+:METRIC_W];
  assign metric1     = quot[METRIC_W+:METRIC_W];
  assign metric2     = quot[2*METRIC_W+:METRIC_W];
  assign one_wins    = metric1 > metric0;
  assign lead_metric = one_wins ? metric1 : metric0;
  assign lead_nid2   = one_wins ? 2'd1 : 2'd0;
  assign two_wins    = metric2 > lead_metric;
  assign win_nid2    = two_wins ? 2'd2 : lead_nid2;

  always @(posedge aclk) begin
    if (state_reg == DIV_PICK) begin
      out_metric_reg <= two_wins ? metric2 : lead_metric;
      out_nid2_reg   <= win_nid2;
      out_hyp_reg    <= hyp_reg[win_nid2*4+:4];
    end
  end

  assign out_valid  = out_valid_reg;
  assign out_mark   = mark_reg;
  assign out_tag    = tag_reg;
  assign out_metric = out_metric_reg;
  assign out_nid2   = out_nid2_reg;
  assign out_hyp    = out_hyp_reg;

endmodule
