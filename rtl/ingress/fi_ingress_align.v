`include "fi_defs.vh"

module fi_ingress_align (
    input  wire                 aclk,
    input  wire                 aresetn,
    input  wire                 flush,
    input  wire [ `FI_NANT-1:0] s_valid,
    output wire                 s_ready,
    input  wire [`FI_VEC_W-1:0] s_data,
    output wire                 vec_valid,
    input  wire                 vec_pop,
    output wire [`FI_VEC_W-1:0] vec_data,
    output wire                 lane_err
);

  localparam NANT = `FI_NANT;
  localparam CPLX_W = `FI_CPLX_W;
  localparam DEPTH_LOG2 = 3;
  localparam DEPTH = 1 << DEPTH_LOG2;
  localparam PTR_W = DEPTH_LOG2 + 1;

  reg  [ PTR_W-1:0] rd_ptr_reg;
  reg  [ PTR_W-1:0] wr_ptr_reg   [      0:NANT-1];
  reg  [CPLX_W-1:0] lane_reg     [0:NANT*DEPTH-1];
  reg               lane_err_reg;

  wire [  NANT-1:0] beat;
  wire [  NANT-1:0] lane_full;
  wire [  NANT-1:0] lane_empty;
  wire              overflow;
  wire [ PTR_W-1:0] rd_ptr_next;

  assign s_ready     = aresetn && !flush;
  assign rd_ptr_next = rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, vec_pop};

  genvar a;
  generate
    for (a = 0; a < NANT; a = a + 1) begin : g_lane
      wire [PTR_W-1:0] fill;

      assign fill                       = wr_ptr_reg[a] - rd_ptr_reg;
      assign beat[a]                    = s_valid[a] && s_ready;
      assign lane_full[a]               = (fill == DEPTH[PTR_W-1:0]);
      assign lane_empty[a]              = (fill == {PTR_W{1'b0}});
      assign vec_data[a*CPLX_W+:CPLX_W] = lane_reg[a*DEPTH+rd_ptr_reg[DEPTH_LOG2-1:0]];

      always @(posedge aclk) begin
        if (beat[a] && !lane_full[a]) begin
          lane_reg[a*DEPTH+wr_ptr_reg[a][DEPTH_LOG2-1:0]] <= s_data[a*CPLX_W+:CPLX_W];
        end
      end
    end
  endgenerate

  // a beat at a full lane empties every lane
  assign overflow  = |(beat & lane_full);
  assign vec_valid = !(|lane_empty);

  integer l;

  always @(posedge aclk) begin
    if (!aresetn) begin
      rd_ptr_reg   <= {PTR_W{1'b0}};
      lane_err_reg <= 1'b0;
      for (l = 0; l < NANT; l = l + 1) begin
        wr_ptr_reg[l] <= {PTR_W{1'b0}};
      end
    end else begin
      rd_ptr_reg   <= rd_ptr_next;
      lane_err_reg <= overflow;
      for (l = 0; l < NANT; l = l + 1) begin
        if (overflow) begin
          wr_ptr_reg[l] <= rd_ptr_next;
        end else if (beat[l]) begin
          wr_ptr_reg[l] <= wr_ptr_reg[l] + 1'b1;
        end
      end
    end
  end

  assign lane_err = lane_err_reg;

endmodule
