module fi_ctrl_pages_sva #(
    parameter NPAGE  = 18,
    parameter RCNT_W = 4
) (
    input logic                    aclk,
    input logic                    aresetn,
    input logic                    flush,
    input logic                    start_valid,
    input logic [             4:0] start_page,
    input logic                    start_valid_reg,
    input logic [             4:0] start_page_reg,
    input logic [             5:0] start_amount,
    input logic [     2*NPAGE-1:0] commit_amount,
    input logic [     3*NPAGE-1:0] decrement_reg,
    input logic [       NPAGE-1:0] free_reg,
    input logic [       NPAGE-1:0] busy_reg,
    input logic [NPAGE*RCNT_W-1:0] page_count
);

  // a page is claimed only while free
  a_claim_free :
  assert property (@(posedge aclk) disable iff (!aresetn || flush)
                   start_valid |-> free_reg[start_page]);

  genvar p;
  generate
    for (p = 0; p < NPAGE; p = p + 1) begin : g_page
      wire [7:0] count = {4'd0, page_count[RCNT_W*p+:RCNT_W]};
      wire [7:0] increment = {6'd0, commit_amount[2*p+:2]} +
          ((start_valid_reg && start_page_reg == p) ? {2'd0, start_amount} : 8'd0);
      wire [7:0] decrement = {5'd0, decrement_reg[3*p+:3]};

      // counts never saturate or drop below zero
      a_no_underflow :
      assert property (@(posedge aclk) disable iff (!aresetn || flush)
                       count + increment >= decrement);
      a_no_overflow :
      assert property (@(posedge aclk) disable iff (!aresetn || flush)
                       count + increment - decrement < (1 << RCNT_W) - 1);

      // a page with readers or being written is never free
      a_count_not_free :
      assert property (@(posedge aclk) disable iff (!aresetn)
                       (page_count[RCNT_W*p+:RCNT_W] != 0 || busy_reg[p]) |-> !free_reg[p]);
    end
  endgenerate

endmodule
