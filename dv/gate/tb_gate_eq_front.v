`timescale 1ns / 10ps
`include "fi_defs.vh"
`include "fi_eq_fields.vh"

module tb_gate_eq_front;

  localparam UNIT = "fi_eq.u_front";

  reg aclk;
  reg aresetn;
  reg in_valid;
  reg [127:0] in_y;
  reg [511:0] in_h;
  reg [23:0] in_hexp;
  reg [19:0] in_yshift;
  reg [5:0] in_yexp;
  reg [2:0] in_rank;
  reg in_zf;
  reg in_pair;
  reg in_fail;
  reg in_bstart;
  reg [23:0] in_tags;

  wire in_ready;
  wire tok_valid;
  wire [`FI_EQTOK_W-1:0] tok_data;
  wire side_valid;
  wire [`FI_EQSIDE_W-1:0] side_data;

  fi_eq_u_front dut (
      .aclk(aclk),
      .aresetn(aresetn),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_y(in_y),
      .in_h(in_h),
      .in_hexp(in_hexp),
      .in_yshift(in_yshift),
      .in_yexp(in_yexp),
      .in_rank(in_rank),
      .in_zf(in_zf),
      .in_pair(in_pair),
      .in_fail(in_fail),
      .in_bstart(in_bstart),
      .in_tags(in_tags),
      .tok_valid(tok_valid),
      .tok_data(tok_data),
      .side_valid(side_valid),
      .side_data(side_data)
  );

  wire [2:0] watched = {
    `include "tb_gate_eq_front.ports"
  };

  // no port of this part leaves the block
  wire low_in_reset = 1'b0;

  task show_outputs;
    $display("  in_ready=%b tok_valid=%b side_valid=%b", in_ready, tok_valid, side_valid);
  endtask

  `include "fi_gate_run.vh"

  initial begin
    in_valid = 1'b0;
    in_y = 'bx;
    in_h = 'bx;
    in_hexp = 'bx;
    in_yshift = 'bx;
    in_yexp = 'bx;
    in_rank = 'bx;
    in_zf = 1'bx;
    in_pair = 1'bx;
    in_fail = 1'bx;
    in_bstart = 1'bx;
    in_tags = 'bx;

    reset_and_check;
  end

endmodule
