`include "fi_defs.vh"

module fi_search_norm (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire                 cand_valid,
    input  wire                 cand_mark,
    input  wire [`FI_IDX_W-1:0] cand_tag,
    input  wire [         25:0] cand_energy,
    output wire [          4:0] num_sel,
    input  wire [         39:0] num_in,
    output wire                 out_valid,
    output wire                 out_mark,
    output wire [`FI_IDX_W-1:0] out_tag,
    output wire [         15:0] out_metric,
    output wire [          1:0] out_nid2,
    output wire [          3:0] out_hyp
);

  localparam NUM_W = 40;
  localparam ENERGY_W = 26;
  localparam DEN_W = 37;
  localparam METRIC_W = 16;
  localparam [4:0] LAST_SEL = 5'd26;
  localparam [3:0] LAST_HYP = 4'd8;
  localparam [4:0] LAST_BIT = 5'd15;

  `include "fi_search_norm_tbl.vh"

  // scan the 27 candidate sums for the largest, first one wins ties
  reg                 scan_reg;
  reg [          4:0] sel_reg;
  reg [          1:0] sel_nid2_reg;
  reg [          3:0] sel_hyp_reg;
  reg [    NUM_W-1:0] best_reg;
  reg [          1:0] best_nid2_reg;
  reg [          3:0] best_hyp_reg;
  reg                 scan_mark_reg;
  reg [`FI_IDX_W-1:0] scan_tag_reg;
  reg [ ENERGY_W-1:0] scan_energy_reg;
  reg                 scan_done_reg;

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      scan_reg      <= 1'b0;
      sel_reg       <= 5'd0;
      sel_nid2_reg  <= 2'd0;
      sel_hyp_reg   <= 4'd0;
      scan_done_reg <= 1'b0;
    end else begin
      scan_done_reg <= scan_reg && (sel_reg == LAST_SEL);
      if (cand_valid) begin
        scan_reg     <= 1'b1;
        sel_reg      <= 5'd0;
        sel_nid2_reg <= 2'd0;
        sel_hyp_reg  <= 4'd0;
      end else if (scan_reg) begin
        sel_reg <= sel_reg + 1'b1;
        if (sel_hyp_reg == LAST_HYP) begin
          sel_hyp_reg  <= 4'd0;
          sel_nid2_reg <= sel_nid2_reg + 1'b1;
        end else begin
          sel_hyp_reg <= sel_hyp_reg + 1'b1;
        end
        if (sel_reg == LAST_SEL) begin
          scan_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge aclk) begin
    if (cand_valid) begin
      scan_mark_reg   <= cand_mark;
      scan_tag_reg    <= cand_tag;
      scan_energy_reg <= cand_energy;
    end
    if (scan_reg && ((sel_reg == 5'd0) || (num_in > best_reg))) begin
      best_reg      <= num_in;
      best_nid2_reg <= sel_nid2_reg;
      best_hyp_reg  <= sel_hyp_reg;
    end
  end

  assign num_sel = sel_reg;

  // metric = floor(2^16 num / (energy * eq_ref)), one quotient bit a cycle
  localparam [1:0] DIV_IDLE = 2'd0;
  localparam [1:0] DIV_SCALE = 2'd1;
  localparam [1:0] DIV_CHECK = 2'd2;
  localparam [1:0] DIV_RUN = 2'd3;

  reg  [          1:0] div_state_reg;
  reg  [    DEN_W-1:0] den_reg;
  reg  [    DEN_W-1:0] rem_reg;
  reg  [    NUM_W-1:0] div_num_reg;
  reg  [ METRIC_W-1:0] quot_reg;
  reg  [          4:0] bit_reg;
  reg                  out_valid_reg;
  reg                  out_mark_reg;
  reg  [`FI_IDX_W-1:0] out_tag_reg;
  reg  [          1:0] out_nid2_reg;
  reg  [          3:0] out_hyp_reg;
  reg                  div_mark_reg;
  reg  [`FI_IDX_W-1:0] div_tag_reg;
  reg  [          1:0] div_nid2_reg;
  reg  [          3:0] div_hyp_reg;
  reg                  zero_energy_reg;

  wire [      DEN_W:0] rem_twice;
  wire                 take;

  assign rem_twice = {rem_reg, 1'b0};
  assign take      = rem_twice >= {1'b0, den_reg};

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      div_state_reg <= DIV_IDLE;
      out_valid_reg <= 1'b0;
      bit_reg       <= 5'd0;
    end else begin
      out_valid_reg <= 1'b0;
      case (div_state_reg)
        DIV_IDLE: begin
          if (scan_done_reg) begin
            div_state_reg <= DIV_SCALE;
          end
        end
        DIV_SCALE: begin
          div_state_reg <= DIV_CHECK;
        end
        DIV_CHECK: begin
          if (zero_energy_reg || (div_num_reg >= {3'b000, den_reg})) begin
            out_valid_reg <= 1'b1;
            div_state_reg <= DIV_IDLE;
          end else begin
            bit_reg       <= 5'd0;
            div_state_reg <= DIV_RUN;
          end
        end
        default: begin
          bit_reg <= bit_reg + 1'b1;
          if (bit_reg == LAST_BIT) begin
            out_valid_reg <= 1'b1;
            div_state_reg <= DIV_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge aclk) begin
    case (div_state_reg)
      DIV_IDLE: begin
        if (scan_done_reg) begin
          div_num_reg     <= best_reg;
          div_mark_reg    <= scan_mark_reg;
          div_tag_reg     <= scan_tag_reg;
          div_nid2_reg    <= best_nid2_reg;
          div_hyp_reg     <= best_hyp_reg;
          zero_energy_reg <= (scan_energy_reg == {ENERGY_W{1'b0}});
          den_reg         <= scan_energy_reg * SRCH_EQ_REF;
        end
      end
      DIV_CHECK: begin
        rem_reg  <= div_num_reg[DEN_W-1:0];
        quot_reg <= zero_energy_reg ? {METRIC_W{1'b0}} : {METRIC_W{1'b1}};
      end
      DIV_RUN: begin
        if (take) begin
          rem_reg <= rem_twice[DEN_W-1:0] - den_reg;
        end else begin
          rem_reg <= rem_twice[DEN_W-1:0];
        end
        quot_reg <= {quot_reg[METRIC_W-2:0], take};
      end
      default: begin
      end
    endcase
    if ((div_state_reg == DIV_CHECK) || (div_state_reg == DIV_RUN)) begin
      out_mark_reg <= div_mark_reg;
      out_tag_reg  <= div_tag_reg;
      out_nid2_reg <= div_nid2_reg;
      out_hyp_reg  <= div_hyp_reg;
    end
  end

  assign out_valid  = out_valid_reg;
  assign out_mark   = out_mark_reg;
  assign out_tag    = out_tag_reg;
  assign out_metric = quot_reg;
  assign out_nid2   = out_nid2_reg;
  assign out_hyp    = out_hyp_reg;

endmodule
